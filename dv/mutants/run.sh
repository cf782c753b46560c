#!/usr/bin/env bash
# Run the mutants of mutants.tsv: "run.sh [--record] [UNIT|TEST|ID ...]"
set -uo pipefail
cd "$(dirname "$0")/../.."

root=$PWD
table=dv/mutants/mutants.tsv
out=$root/build/mutants
jobs=${MUTANT_JOBS:-4}
# Each process of a run may use MUTANT_TIMEOUT seconds of processor time,
# which means the same on a loaded machine as on an idle one. The wall-clock
# limit only catches a hang.
limit=${MUTANT_TIMEOUT:-300}
wall_limit=${MUTANT_WALL:-1800}

record=0
if [ "${1:-}" = --record ]; then
  record=1
  shift
fi

# The rows asked for: a unit (repl selects unit_repl), a test name or a row id
select_rows() {
  awk -F'\t' -v want="$*" '
    BEGIN { n = split(want, w, " ") }
    $1 !~ /^m[0-9]+$/ { next }
    {
      keep = (n == 0)
      for (i = 1; i <= n; i++) if ($7 == "unit_" w[i] || $7 == w[i] || $1 == w[i]) keep = 1
      if (keep) print
    }' "$table"
}

# The line that holds the old text: the drawn one, or else the only one in the
# file, so a row follows its line when lines above it are added or removed
locate() {
  OLD_TEXT="$3" awk -v n="$2" '
    { t = $0; sub(/^[ \t]+/, "", t); sub(/[ \t]+$/, "", t) }
    t == ENVIRON["OLD_TEXT"] { hits++; last = NR; if (NR == n) exact = NR }
    END { if (exact) print exact; else if (hits == 1) print last }' "$1"
}

# A private copy of everything the Makefile's test target reads
make_copy() {
  rm -rf "$1"
  mkdir -p "$1"
  cp -r Makefile tools rtl dv sw formal "$1"/
}

# The Makefile's target of a test: unit.NAME, full.NAME.SEED with the seed
# that dv/tests.list gives it, or pnr.NAME.SEED for a test that only
# dv/tests_pnr.list holds
test_target() {
  local test=$1 seed
  if [[ $test == unit_* ]]; then
    [ -f "dv/unit/${test#unit_}/files.f" ] || return 3
    echo "unit.${test#unit_}"
    return
  fi
  seed=$(awk -v t="$test" '$1 == t { print $2; exit }' dv/tests.list)
  if [ -n "$seed" ]; then
    echo "full.$test.$seed"
    return
  fi
  seed=$(awk -v t="$test" '$1 == t { print $2; exit }' dv/tests_pnr.list)
  [ -n "$seed" ] || return 3
  echo "pnr.$test.$seed"
}

# Run one test in a copy through the Makefile's own target for that test
run_test() {
  local dir=$1 test=$2 target log
  target=$(test_target "$test") || return 3
  if [[ $test == unit_* ]]; then
    log=$dir/build/test/$test.log
  else
    log=$dir/build/test/$target.log
  fi
  echo "$log" >"$dir/log_path"
  mkdir -p "$dir/build/test/results"
  (
    ulimit -t "$limit"
    env -u MAKEFLAGS -u MAKEOVERRIDES -u MFLAGS -u MAKELEVEL \
      timeout -k 10 "$wall_limit" make -C "$dir" --no-print-directory BUILD="$dir/build" \
      gen "$dir/build/test/results/$target" >"$dir/make.log" 2>&1
  )
}

# Verdict of a finished run: result and a short note
verdict() {
  local dir=$1 rc=$2 log
  log=$(cat "$dir/log_path" 2>/dev/null)
  if [ "$rc" -eq 3 ]; then
    echo -e "not-run\tno such test"
  elif [ "$rc" -eq 124 ] || [ "$rc" -eq 137 ]; then
    echo -e "not-run\ttime-out after ${wall_limit} s of wall time"
  elif grep -Eq '[0-9]+ (CPU time limit exceeded|Killed) ' "$dir/make.log"; then
    echo -e "not-run\tstopped by a signal, such as the limit of ${limit} s of processor time"
  elif grep -q '^PASS ' "$dir/make.log"; then
    echo -e "survived\ttest passed"
  elif [ -f "$log" ] && grep -Eq '^[^ ]+:[0-9]+: error:' "$log" && ! grep -q 'Time:' "$log"; then
    echo -e "not-run\tbuild error: $(grep -Em1 '^[^ ]+:[0-9]+: error:' "$log" | cut -c1-100)"
  elif [ -f "$log" ] && grep -Eq 'Time:|^TEST FAILED' "$log"; then
    echo -e "killed\t$(grep -Em1 '^(ERROR|FATAL|MISMATCH|TEST FAILED)' "$log" | cut -c1-100)"
  else
    echo -e "not-run\tno verdict in the log"
  fi
}

# Each test once without a mutant: a failing test can kill nothing. A pass
# that make test left in build/test/results is taken instead of a second run,
# unless a file that the test reads has changed since.
check_base() {
  local test=$1 dir=$out/baseline/$1 target result rc
  if target=$(test_target "$test"); then
    result=$root/build/test/results/$target
    if [ -f "$result" ] && grep -q '^PASS ' "$result" &&
      [ -z "$(find Makefile tools rtl dv sw formal -newer "$result" ! -path 'dv/mutants/*' \
        ! -path 'dv/coverage/*' -print -quit)" ]; then
      echo pass >"$out/baseline/$test.result"
      return
    fi
  fi
  make_copy "$dir"
  run_test "$dir" "$test"
  rc=$?
  case $rc in
    0) echo pass ;;
    3) echo missing ;;
    *) echo fail ;;
  esac >"$out/baseline/$test.result"
}

mutant() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 dir=$out/$1 at moved="" indent rc
  at=$(locate "$file" "$line" "$old")
  if [ -z "$at" ]; then
    echo -e "$id\tstale\t$test\tthe old text is no longer in $file" >"$out/$id.result"
    return
  fi
  [ "$at" = "$line" ] || moved="(now line $at) "
  case $(cat "$out/baseline/$test.result") in
    missing)
      echo -e "$id\tnot-run\t$test\t${moved}no such test" >"$out/$id.result"
      return
      ;;
    fail)
      echo -e "$id\tnot-run\t$test\t${moved}test fails without the mutant" >"$out/$id.result"
      return
      ;;
  esac
  make_copy "$dir"
  indent=$(sed -n "${at}p" "$file" | sed 's/[^[:space:]].*//')
  NEW_LINE="$indent$new" awk -v n="$at" 'NR == n { print ENVIRON["NEW_LINE"]; next } { print }' \
    "$file" >"$dir/$file"
  run_test "$dir" "$test"
  rc=$?
  verdict "$dir" $rc | awk -F'\t' -v OFS='\t' -v id="$id" -v test="$test" -v moved="$moved" \
    '{ print id, $1, test, moved $2 }' >"$out/$id.result"
}

rows=$(select_rows "$@")
[ -n "$rows" ] || { echo "run.sh: no rows for: $*"; exit 1; }
mkdir -p "$out/baseline"
rm -f "$out"/m*.result "$out"/baseline/*.result

# Baselines, then the mutants, at most $jobs at once
for test in $(cut -f7 <<<"$rows" | sort -u); do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  check_base "$test" &
done
wait
while IFS=$'\t' read -r id file line old new kind test status; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
  mutant "$id" "$file" "$line" "$old" "$new" "$test" &
done <<<"$rows"
wait

# Report in table order
cut -f1 <<<"$rows" | while read -r id; do cat "$out/$id.result"; done >"$out/results.tsv"
column -t -s$'\t' "$out/results.tsv"
killed=$(awk -F'\t' '$2 == "killed"' "$out/results.tsv" | wc -l)
survived=$(awk -F'\t' '$2 == "survived"' "$out/results.tsv" | wc -l)
not_run=$(awk -F'\t' '$2 != "killed" && $2 != "survived"' "$out/results.tsv" | wc -l)
echo "$killed killed, $survived survived, $not_run not run"

# Copy the verdicts into the status column; equivalence proofs and waivers stay
if [ $record -eq 1 ]; then
  awk -F'\t' -v OFS='\t' 'NR == FNR { result[$1] = $2; next }
    ($1 in result) && $8 !~ /^(equivalent|waived)/ { $8 = result[$1] } { print }' \
    "$out/results.tsv" "$table" >"$out/table.tsv" && cp "$out/table.tsv" "$table"
fi

# Anything but a kill fails, unless the row is proved equivalent or waived
failed=$(awk -F'\t' 'NR == FNR { excused[$1] = ($8 ~ /^(equivalent|waived)/); next }
  $2 != "killed" && !excused[$1]' "$table" "$out/results.tsv" | wc -l)
[ "$failed" -eq 0 ]
