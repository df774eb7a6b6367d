#!/usr/bin/env bash
# Runs the rows of dv/mutants/mutants.tsv, each on its own copy of the
# repository under build/mutants/<id>, never on the design itself.
#   run.sh [unit|id ...]   rows of the named units or ids, or every row
# MUTANT_JOBS (1 to 4) copies run at a time.
set -uo pipefail
cd "$(dirname "$0")/../.."

TABLE=dv/mutants/mutants.tsv
OUT=build/mutants
SOURCES="rtl dv Makefile syn"
JOBS=${MUTANT_JOBS:-2}
[ "$JOBS" -ge 1 ] && [ "$JOBS" -le 4 ] || JOBS=2
BUILD_LIMIT=1800
BASE_LIMIT=3600
TIMEOUT_FLOOR=300
TIMEOUT_FACTOR=3
MAX_WAIVED=2
LINE_DRIFT=40
PROOF_LIMIT=3600

# COMPILER CACHE
# Every copy compiles through the cache of this repository (see the Makefile),
# with this folder as the base, so copies at different paths share objects.
export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
export CCACHE_BASEDIR=$PWD

submake() {
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make --no-print-directory JOBS=2 "$@"
}

# BUILD, THEN TEST
# The unit targets build and run in one recipe. To keep a build error apart
# from a failed check, the binaries that the test target depends on are made
# first, and the test runs only once make reports them up to date. A test
# with no binary prerequisites cannot be split this way and is refused.
build_and_test() {
  local dir=$1 test=$2 limit=$3 bins bin rc
  bins=$(submake -C "$dir" -pq "$test" 2>/dev/null \
    | awk -v t="$test:" '$1 == t { $1 = ""; print; exit }')
  if [ -z "$bins" ]; then
    echo "no test"
    return
  fi
  # Some unit rules leave the object directory to Verilator, which does not
  # create its parents in a fresh copy.
  for bin in $bins; do
    mkdir -p "$dir/$(dirname "$bin")"
  done
  # shellcheck disable=SC2086
  if ! timeout -k 30 "$BUILD_LIMIT" env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
      make --no-print-directory JOBS=2 -C "$dir" $bins > "$dir/build.log" 2>&1 \
    || ! submake -C "$dir" -q $bins; then
    if grep -q '%Error' "$dir/build.log"; then
      echo "no build"
    else
      echo "setup error"
    fi
    return
  fi
  timeout -k 30 "$limit" env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
    make --no-print-directory JOBS=2 -C "$dir" "$test" > "$dir/test.log" 2>&1
  rc=$?
  # A bench run or build cut at its own wall-time limit (dv/timed-run) is a
  # time-out as well, never a kill.
  case $rc in
    0) echo "survived" ;;
    124 | 137) echo "timeout" ;;
    *)
      if grep -rqs --include='*.log' '^TIME LIMIT: ' "$dir/test.log" "$dir/build"; then
        echo "timeout"
      else
        echo "killed"
      fi
      ;;
  esac
}

# Directories that the root Makefile includes from are copied as well.
fresh_copy() {
  local extra
  extra=$(awk '/^-?include/ { for (i = 2; i <= NF; i++) print $i }' Makefile \
    | cut -d/ -f1 | sort -u | while read -r top; do
      [[ " $SOURCES " != *" $top "* && -d $top ]] && echo "$top"
    done)
  rm -rf "$1"
  mkdir -p "$1"
  # shellcheck disable=SC2086
  cp -r $SOURCES $extra "$1"/
}

# Object files are large, so only logs are kept.
prune() {
  [ -d "$1/build" ] && find "$1/build" -type f ! -name '*.log' -delete
}

# BASELINE
# Each unit first runs unmodified on a copy. It must pass, and its wall time
# sets the time-out of its mutants.
baseline() {
  local unit=$1 test=$2 dir=$OUT/base_$unit start result elapsed
  fresh_copy "$dir"
  start=$SECONDS
  result=$(build_and_test "$dir" "$test" "$BASE_LIMIT")
  case $result in
    survived) result=pass ;;
    killed) result=fail ;;
  esac
  elapsed=$((SECONDS - start))
  prune "$dir"
  # The rows of the unit start once this file is there, so it is written last
  printf '%s\t%s\n' "$result" "$elapsed" > "$dir/result.new"
  mv "$dir/result.new" "$dir/result"
  printf 'baseline %-8s %-10s %5d s\n' "$unit" "$result" "$elapsed"
}

# ONE MUTANT
mutant() {
  local id=$1 unit=$2 kind=$3 file=$4 line=$5 old=$6 new=$7 test=$8 status=$9
  local dir=$OUT/$id limit start result detail="" actual changed
  limit=$(cut -f2 "$OUT/base_$unit/result")
  limit=$((limit * TIMEOUT_FACTOR))
  [ "$limit" -lt "$TIMEOUT_FLOOR" ] && limit=$TIMEOUT_FLOOR
  start=$SECONDS
  fresh_copy "$dir"

  # Edits elsewhere in the file move a line without changing it, so the old
  # text is looked for at the recorded line first and then at the nearest
  # line within LINE_DRIFT. It counts as gone only when it is in neither.
  # The old text goes in through the environment, because awk -v would
  # expand its backslashes.
  line=$(WANT=$old awk -v at="$line" -v drift="$LINE_DRIFT" '
    BEGIN { want = ENVIRON["WANT"] }
    { text = $0; sub(/^[[:space:]]+/, "", text)
      if (text == want) { d = NR - at; if (d < 0) d = -d
        if (d <= drift && (best == "" || d < bestd)) { best = NR; bestd = d } } }
    END { print (best == "" ? 0 : best) }' "$dir/$file")
  if [ "$line" -eq 0 ]; then
    result="line gone"
  else
    NEW_TEXT=$new perl -i -pe \
      "if (\$. == $line) { s/^(\\s*).*\$/\$1\$ENV{NEW_TEXT}/ }" "$dir/$file"
    changed=$(diff "$file" "$dir/$file" | grep -c '^[<>]')
    if [ "$changed" -ne 2 ]; then
      result="not applied"
    else
      result=$(build_and_test "$dir" "$test" "$limit")
    fi
  fi

  case $result in
    killed)
      detail=$(grep -m1 ': FAIL' "$dir/test.log")
      detail="$detail / $(grep -rhm1 -E 'Assertion failed|TEST FAILED|%Fatal|%Error' "$dir/build" \
        --include='*.log' | head -n 1 | cut -c1-160)"
      ;;
    survived | timeout)
      [ "$result" = timeout ] && detail="limit $limit s"
      [[ $status == waived* ]] && result="$result, waived"
      ;;
    "no build")
      detail=$(grep -m1 '%Error' "$dir/build.log")
      ;;
  esac
  prune "$dir"
  printf '%s\t%s\t%s\t%s:%s\t%s\t%d\t%s\n' "$id" "$unit" "$kind" "$file" "$line" \
    "$result" $((SECONDS - start)) "$detail" > "$dir/result"
  printf '%-4s %-8s %-8s %-32s %-18s %5d s  %s\n' "$id" "$unit" "$kind" "$file:$line" \
    "$result" $((SECONDS - start)) "$detail"
}

# ROWS
mkdir -p "$OUT"
rows=$(awk -F'\t' -v list=" $* " \
  '$1 ~ /^m[0-9]+$/ && (list == "  " || index(list, " " $2 " ") || index(list, " " $1 " "))' "$TABLE")
if [ -z "$rows" ]; then
  echo "run.sh: no rows for units: ${*:-all}"
  exit 1
fi
units=$(cut -f2 <<< "$rows" | sort -u)
for name in "$@"; do
  [[ $name =~ ^m[0-9]+$ ]] || grep -qx "$name" <<< "$units" || echo "run.sh: no rows drawn for $name"
done

# Results of an earlier run must not start a row or stand in the summary.
for unit in $units; do
  rm -rf "${OUT:?}/base_$unit"
done
cut -f1 <<< "$rows" | while read -r id; do
  rm -f "$OUT/$id/result"
done

pool() {
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do
    wait -n
  done
  "$@" < /dev/null &
}

# SCHEDULE
# Baselines start first, those of the units with the most rows first. A row
# starts as soon as the baseline of its own unit has ended, not after every
# baseline. Of the rows that can start, those of the unit with the longest
# baseline go first, so that no long copy is left to run alone at the end.
for unit in $(cut -f2 <<< "$rows" | sort | uniq -c | sort -k1,1nr -k2,2 | awk '{ print $2 }'); do
  pool baseline "$unit" "$(awk -F'\t' -v u="$unit" '$2 == u { print $8; exit }' <<< "$rows")"
done

no_baseline() {
  mkdir -p "$OUT/$1"
  printf '%s\t%s\t%s\t%s:%s\tno baseline\t0\t\n' "$1" "$2" "$3" "$4" "$5" > "$OUT/$1/result"
  printf '%-4s %-8s %-8s %-32s no baseline\n' "$1" "$2" "$3" "$4:$5"
}

mapfile -t pending <<< "$rows"
while [ "${#pending[@]}" -gt 0 ]; do
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do
    wait -n
  done
  pick=""
  longest=-1
  for i in "${!pending[@]}"; do
    unit=$(cut -f2 <<< "${pending[i]}")
    [ -f "$OUT/base_$unit/result" ] || continue
    base=$(cut -f2 "$OUT/base_$unit/result")
    if [ "$base" -gt "$longest" ]; then
      longest=$base
      pick=$i
    fi
  done
  if [ -z "$pick" ]; then
    # Every baseline still missing has ended without a result when nothing runs
    if [ "$(jobs -rp | wc -l)" -eq 0 ]; then
      for i in "${!pending[@]}"; do
        IFS=$'\t' read -r id unit kind file line _ <<< "${pending[i]}"
        no_baseline "$id" "$unit" "$kind" "$file" "$line"
      done
      pending=()
    else
      wait -n
    fi
    continue
  fi
  IFS=$'\t' read -r id unit kind file line old new test status <<< "${pending[pick]}"
  unset 'pending[pick]'
  if [ "$(cut -f1 "$OUT/base_$unit/result")" != pass ]; then
    no_baseline "$id" "$unit" "$kind" "$file" "$line"
    continue
  fi
  pool mutant "$id" "$unit" "$kind" "$file" "$line" "$old" "$new" "$test" "$status"
done

# EQUIVALENCE PROOFS
# A survivor whose status reads "equivalent (make <target>): <reason>" passes
# only when that target exits 0 in this run. Each target named by a drawn row
# runs once, on the repository itself rather than a mutant copy, and writes
# under OUT. It starts beside the last rows instead of after them, and its
# exit code is read only for a survivor. Such a row is not a waiver.
prove() {
  timeout -k 30 "$PROOF_LIMIT" env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
    make --no-print-directory JOBS=2 BUILD="$OUT/proofs" "$1" \
    < /dev/null > "$OUT/proof_$1.log" 2>&1
  echo $? > "$OUT/proof_$1.rc"
}

declare -A proof_rc
while IFS=$'\t' read -r _ _ _ _ _ _ _ _ status; do
  [[ $status =~ ^equivalent\ \(make\ ([[:alnum:]_.-]+)\):\ [^[:space:]] ]] || continue
  target=${BASH_REMATCH[1]}
  [ -z "${proof_rc[$target]+set}" ] || continue
  proof_rc[$target]=started
  rm -f "$OUT/proof_$target.rc"
  prove "$target" &
done <<< "$rows"
target=""
wait

# A proof that left no exit code fails
for target in "${!proof_rc[@]}"; do
  proof_rc[$target]=$(cat "$OUT/proof_$target.rc" 2> /dev/null || echo none)
done
target=""

while IFS=$'\t' read -r id _ _ _ _ _ _ _ status; do
  [[ $status == equivalent* && -f $OUT/$id/result ]] || continue
  result=$(cut -f5 "$OUT/$id/result")
  [[ $result == survived || $result == timeout ]] || continue
  detail=$(cut -f7 "$OUT/$id/result")
  if [[ $status =~ ^equivalent\ \(make\ ([[:alnum:]_.-]+)\):\ [^[:space:]] ]]; then
    target=${BASH_REMATCH[1]}
    if [ "${proof_rc[$target]}" = 0 ]; then
      verdict="$result, equivalent"
    else
      verdict="$result, not proved"
    fi
    detail="${detail:+$detail, }make $target exit ${proof_rc[$target]}"
  else
    verdict="$result, no proof named"
    detail="${detail:+$detail, }status must start with: equivalent (make <target>):"
  fi
  awk -F'\t' -v OFS='\t' -v verdict="$verdict" -v detail="$detail" \
    '{ $5 = verdict; $7 = detail; print }' "$OUT/$id/result" > "$OUT/$id/result.new"
  mv "$OUT/$id/result.new" "$OUT/$id/result"
  printf '%-4s %-17s %-32s %-18s %s\n' "$id" proof "${target:+make $target}" "$verdict" "$detail"
  target=""
done <<< "$rows"

# SUMMARY
# Only killed, waived and proved equivalent rows pass. A row that no longer
# builds or whose line is gone must leave the table.
# A row that ended without writing its result fails as well.
while IFS=$'\t' read -r id unit kind file line _; do
  if [ -f "$OUT/$id/result" ]; then
    cat "$OUT/$id/result"
  else
    printf '%s\t%s\t%s\t%s:%s\tno result\t0\t\n' "$id" "$unit" "$kind" "$file" "$line"
  fi
done <<< "$rows" > "$OUT/results.tsv"
echo
awk -F'\t' '{ n[$5]++ } END { for (s in n) printf "%-16s %d\n", s, n[s] }' "$OUT/results.tsv" | sort
bad=$(awk -F'\t' '$5 != "killed" && $5 !~ /, (waived|equivalent)$/' "$OUT/results.tsv")
waived=$(awk -F'\t' '$1 ~ /^m[0-9]+$/ && $9 ~ /^waived/' "$TABLE" | wc -l)
if [ "$waived" -gt "$MAX_WAIVED" ]; then
  bad=$(printf '%s\ntable\t\t\t\t%d rows waived, at most %d\n' "$bad" "$waived" "$MAX_WAIVED" | sed '/^$/d')
fi
if [ -n "$bad" ]; then
  echo "mutants: FAIL"
  cut -f1,5 <<< "$bad"
  exit 1
fi
echo "mutants: PASS ($(wc -l < "$OUT/results.tsv") rows)"
