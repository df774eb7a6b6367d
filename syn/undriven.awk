# Lists every net that read_slang drives from an x constant, which is how it
# represents a variable or port that nothing assigns.
/^module / { module_name = $2 }
/^ *cell \$buf / { in_buf = 1; from_x = 0 }
in_buf && /connect \\A / && /[0-9]+'[01xz]*x/ { from_x = 1 }
in_buf && /connect \\Y / { target = $3 " " $4 }
/^ *end$/ {
  if (in_buf && from_x) {
    print "undriven net: " module_name " " target
    found = 1
  }
  in_buf = 0
}
END { exit found }
