#!/usr/bin/env bash
# Draws the mutant lines into dv/mutants/mutants.tsv.
#   draw.sh               draw 15 control and 15 data lines into a new table
#   draw.sh --add C D     draw C more control and D more data lines
#   draw.sh --add C D U   the same, from the lines of unit U alone
#   draw.sh --candidates  print the candidate pool and stop
# The table is never rewritten. An added draw skips lines already in it and
# continues the ids.
set -euo pipefail
cd "$(dirname "$0")/../.."

UNITS="port qos mapq sched refresh rdret fsw regs"
SEED=fayal-lpddrc-mutants
PER_KIND=15
TABLE=dv/mutants/mutants.tsv

# CANDIDATES
# One output line per candidate: unit, kind, file, line, old text, new text.
# Skipped: comments, declarations, loop headers, generate conditions,
# parameter overrides, reset conditions, directives and macros (`include,
# assertions), `ifndef SYNTHESIS blocks and assertion sections, which run from
# their ASSERTIONS label to the next section label. The fault is the first
# operator of the list below that the line holds, applied to its first
# occurrence.
candidates() {
  local unit file
  for unit in $UNITS; do
    for file in $(ls rtl/"$unit"/*.sv | grep -v '_pkg\.sv$' | LC_ALL=C sort); do
      UNIT=$unit perl -ne '
        BEGIN {
          @ops = (
            [q{(?<![=!<>])==(?!=)}, "!="], [q{!=(?!=)}, "=="],
            [q{&&}, "||"], [q{\|\|}, "&&"],
            [q{(?<![<])<=}, "<"], [q{(?<![>])>=}, ">"],
            [q{(?<![<])<(?![<=])}, "<="], [q{(?<![-=>|])>(?![>=])}, ">="],
            [q{\+ 1(?![\d.])}, "- 1"],
            [q{(?<![\w\x27])1\x27b1}, "1\x27b0"], [q{(?<![\w\x27])1\x27b0}, "1\x27b1"],
            [q{!(?!=)}, ""], [q{(?<![\^])~(?![&|\^])}, ""]);
          $ctl = qr/^(valid|ready|en|enable|grant|req|busy|full|empty|space|state|count|
                     credit|pend\w*|done|start|last|first|ack|stall|hold|allow|urgent|
                     fire|push|pop|ptr|hit|flush|issue|retry|drain|active|idle|pick|sel|
                     win|starve|budget|timer|settle\w*|due|lock|wait|left|leave|alloc|
                     eligible|open|late|take|want|load|admit|avail)$/x;
          $dat = qr/^(data|addr|baddr|strb|id|err|resp|tag|slot|bank|row|col|mask|lanes?|
                     offset|weight|hash|cost|level|size|len|burst|page|region|wrap|
                     deadline|prio|block|port|cmd|txn|step|cap|floor|limit|value)$/x;
        }
        chomp; $n = $.;
        ($code = $_) =~ s{//.*}{};
        ($text = $_) =~ s/^\s+//;
        if ($code =~ /^\s*`ifndef\s+SYNTHESIS/) { $skip_ifndef = 1; next }
        if ($skip_ifndef) { $skip_ifndef = 0 if $code =~ /^\s*`(endif|else)/; next }
        if (m{^\s*//\s*[A-Z][A-Z0-9 ]+$}) { $skip_assert = /ASSERTIONS/ ? 1 : 0; next }
        if ($code =~ /^\s*endmodule/) { $skip_assert = 0; next }
        next if $skip_assert;
        next if $code =~ /^\s*$/ || $code =~ m{^\s*(/\*|\*)};
        if ($macro_depth > 0) { $macro_depth += tr/(// - tr/)//; next }
        if ($code =~ /^\s*`/) { $macro_depth = tr/(// - tr/)//; next }
        next if $code =~ /\$(error|fatal|warning|info|display)/;
        next if $code =~ /^\s*(end\s+)?(else\s+)?if\s*\(.*begin\s*:/;
        next if $code =~ /^\s*(input|output|inout|parameter|localparam|typedef|logic|wire|reg|bit|int|integer|genvar|import|module|function|task)\b/;
        next if $code =~ /^\s*(\w+::)?\w+_t\b(?!\s*\x27)/;
        next if $code =~ /^\s*for\s*\(/;
        next if $code =~ /^\s*\.[A-Z][A-Z0-9_]*\s*\(/;
        next if $code =~ /^\s*(end\s+else\s+)?if\s*\(\s*!\s*\w*rst\w*\s*\)/;

        # KIND
        # A condition is control. An assignment goes by the tokens of its
        # target (field name if any), then by whether its value is boolean
        # or a single bit constant.
        # A continued statement keeps the kind of its first line.
        ($stmt = $code) =~ s/^\s*(\w+|default)\s*:(?!:)\s*(?=\w)//;
        if ($stmt =~ /^\s*((end\s+)?else\s+)?(if|case|unique|priority|while)\b/) {
          $kind = "control";
        } elsif ($stmt =~ /^\s*return\b()(.*)/ || $stmt =~ /^\s*(?:assign\s+)?([\w\.\[\]:+\-\x27 {},]+?)\s*(?:<=|[|&^]?=)(?!=)(.*)/
                 || $stmt =~ /^\s*\.(\w+)\s*\((.*)/) {
          ($target, $value) = ($1, $2);
          $target =~ s/\[[^\]]*\]//g while $target =~ /\[/;
          $target =~ s/^[{\s]*([\w\.]+).*/$1/;
          $target =~ s/.*\.//;
          @tokens = grep { !/^[a-z]$/ && !/^m\d$/ } split /_/, $target;
          if (grep { $_ =~ $ctl } @tokens) { $kind = "control" }
          elsif (grep { $_ =~ $dat } @tokens) { $kind = "data" }
          elsif ($value !~ /\?/ && $value =~ /&&|\|\||[=!]=|(?<![<>])[<>](?![<>])|!/) { $kind = "control" }
          elsif ($value =~ /^\s*\(?1\x27b[01]\)?\s*[;,)]/) { $kind = "control" }
          else { $kind = "data" }
        }
        next unless defined $kind;

        # non-blocking assignment: its own <= is no operator
        $start = 0;
        $start = $+[0] if $code =~ /^\s*[\w\.\[\]:+\-\x27 {},]+?\s*<=/;
        for $op (@ops) {
          ($pat, $rep) = @$op;
          pos($code) = $start;
          next unless $code =~ /\G.*?($pat)/g;
          ($s, $e) = ($-[1], $+[1]);
          $old = $text;
          ($new = $_) =~ s/^\s+//;
          $indent = length($_) - length($new);
          substr($new, $s - $indent, $e - $s) = $rep;
          print join("\t", $ENV{UNIT}, $kind, $ARGV, $n, $old, $new), "\n";
          last;
        }
      ' "$file"
    done
  done
}

if [ "${1:-}" = "--candidates" ]; then
  candidates
  exit 0
fi

# DRAW
add=0
count_control=$PER_KIND
count_data=$PER_KIND
if [ "${1:-}" = "--add" ]; then
  add=1
  count_control=${2:?--add needs a control and a data count}
  count_data=${3:?--add needs a control and a data count}
  [ -f "$TABLE" ] || { echo "draw.sh: no table to add to" >&2; exit 1; }
  if [ -n "${4:-}" ]; then
    [[ " $UNITS " == *" $4 "* ]] || { echo "draw.sh: no unit $4 in: $UNITS" >&2; exit 1; }
    UNITS=$4
  fi
elif [ -f "$TABLE" ]; then
  echo "draw.sh: $TABLE exists; use --add to draw more rows" >&2
  exit 1
fi

pool=$(mktemp)
trap 'rm -f "$pool"' EXIT
candidates > "$pool"
if [ "$add" -eq 1 ]; then
  awk -F'\t' 'NR == FNR { if ($1 ~ /^m[0-9]+$/) seen[$4 ":" $5] = 1; next }
    !(($3 ":" $4) in seen)' "$TABLE" "$pool" > "$pool.new"
  mv "$pool.new" "$pool"
  next_id=$(awk -F'\t' '$1 ~ /^m[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 1 }' "$TABLE")
else
  next_id=1
  {
    printf '# Every row is a deliberate test bug. dv/mutants/run.sh applies it to a copy of the\n'
    printf '# repository under build/mutants and never to the design. Rows are drawn by\n'
    printf '# dv/mutants/draw.sh. Only the status column is edited by hand, and a row is\n'
    printf '# removed only when it does not build or its line is gone.\n'
    printf 'id\tunit\tkind\tfile\tline\told\tnew\ttest\tstatus\n'
  } > "$TABLE"
fi

for kind in control data; do
  count=count_$kind
  awk -F'\t' -v k="$kind" '$2 == k' "$pool" \
    | shuf -n "${!count}" --random-source=<(yes "$SEED")
done | LC_ALL=C sort -t$'\t' -k3,3 -k4,4n \
  | awk -F'\t' -v OFS='\t' -v id="$next_id" \
      '{ printf "m%02d\t%s\t%s\t%s\t%s\t%s\t%s\tunit-%s\tdrawn\n", id++, $1, $2, $3, $4, $5, $6, $1 }' \
  >> "$TABLE"
