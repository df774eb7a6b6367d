# Elaboration checks, run after read_slang and hierarchy have set the top.
proc
flatten
opt_clean
check -assert -nolatches
stat
