#!/usr/bin/env bash
# Coverage build, runs, merge and report: run.sh BUILD_DIR GEN_DIR [build|runs]
set -uo pipefail
cd "$(dirname "$0")/../.."

OUT=${1:?build folder}
GEN=${2:?generated include folder}
STEPS=${3:-all}
JOBS=${JOBS:-2}
VERILATOR=${VERILATOR:-verilator}
VERILATOR_COVERAGE=${VERILATOR_COVERAGE:-verilator_coverage}

# Verilator only converts here, and build() compiles the C++ itself
VFLAGS=(--cc --exe --main --timing -j 2 -Wno-fatal --x-initial unique --x-assign unique
  --coverage-line --coverage-user +incdir+"$GEN" --top-module tb -o tb)

start=$(date +%s)
mkdir -p "$OUT/logs"

# Builds: the top level with the cover points bound in, then each unit. The
# top level is the 256-set build, and runs each test of its two lists once.
# It takes longest, so it compiles on every core while the units are built
# beside it two compiles at a time.
build() {
  local name=$1 jobs=$2 runtime=$3 level=$4
  shift 4
  local dir=$OUT/obj_$name
  local log=$OUT/logs/build_$name.log
  if ! { "$VERILATOR" "${VFLAGS[@]}" -Mdir "$dir" "$@" && compile "$dir" "$jobs" "$runtime" "$level"; } > "$log" 2>&1; then
    tail -20 "$log"
    echo "coverage: build of $name failed ($log)"
    return 1
  fi
  echo "built $name"
}

# The top level's design code is compiled at -O1, since -O0 made its runs
# five times slower. Where each generated file stands alone, the files that
# are mostly the testbench's processes (its initial blocks and the forked
# test dispatch) are compiled at -O0 first. -O1 took three to four times as
# long on that coroutine code, which runs far less often than the design's.
#
# A unit that runs on one seed is compiled at -O0 and one with a seeds file
# at -Og. -Og compiled nearly as fast as -O0 and ran nearly as fast as -O1,
# and at -O0 the tag pipeline's 16 runs took longer than its compile saved.
#
# The unit builds share one copy of Verilator's runtime. The first one leaves
# its objects in RUNTIME, and the later ones copy them in before make, which
# takes them as newer than their sources.
compile() {
  local dir=$1 jobs=$2 runtime=$3 level=$4
  local processes=() object
  if [ "$level" != -O0 ] && [ ! -e "$dir/Vtb_vm_classes_0.cpp" ]; then
    mapfile -t processes < <(awk -f dv/coverage/process_files.awk "$dir"/Vtb___024root__[0-9]*.cpp)
  fi
  if [ -n "$runtime" ] && [ -d "$runtime" ]; then
    cp "$runtime"/*.o "$dir"/ || return 1
  fi
  # The precompiled header holds its optimization level, so the second pass
  # makes it again, and -o keeps the first pass's objects as they are
  local keep=()
  if [ ${#processes[@]} -gt 0 ]; then
    model_make "$dir" "$jobs" OPT_FAST=-O0 "${processes[@]}" || return 1
    rm -f "$dir"/Vtb__pch.h.fast.gch
    for object in "${processes[@]}"; do
      keep+=(-o "$object")
    done
  fi
  model_make "$dir" "$jobs" OPT_FAST="$level" OPT_SLOW=-O0 OPT_GLOBAL=-O1 "${keep[@]}" || return 1
  if [ -n "$runtime" ] && [ ! -d "$runtime" ]; then
    mkdir -p "$runtime"
    cp "$dir"/verilated*.o "$runtime"/
  fi
}

# The model's own make must not join the calling make's job pool, which
# would hold it to that pool's two jobs whatever -j says
model_make() {
  local dir=$1 jobs=$2
  shift 2
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -C "$dir" -f Vtb.mk -j "$jobs" "$@"
}

units=()
for list in dv/unit/*/files.f; do
  units+=("$(basename "$(dirname "$list")")")
done

# The top level takes the tests of its two lists only. Verilator inlines each
# test into the dispatch that calls it, so every other test would only make
# the build longer. We build from a copy of dv/tests without the other tests'
# dispatch lines, whose include folder comes first. A listed test that the
# copy lacks fails its run as an unknown test.
select_tests() {
  local copy=$OUT/selected/dv/tests
  rm -rf "$OUT/selected"
  mkdir -p "$copy"
  awk '!/^#/ && NF { print $1 }' dv/tests_pnr.list dv/regress_pnr.list | sort -u > "$OUT/selected/names"
  for file in dv/tests/*.svh; do
    awk -v names="$OUT/selected/names" '
      BEGIN { while ((getline name < names) > 0) keep[name] = 1 }
      /^ *"[a-z0-9_]+": / {
        name = $0
        sub(/^ *"/, "", name)
        sub(/".*/, "", name)
        if (!(name in keep)) next
      }
      { print }' "$file" > "$copy/$(basename "$file")" || return 1
  done
  echo "+incdir+$copy"
}

if [ "$STEPS" != runs ]; then
  rm -rf "$OUT"/logs/build_*.log "$OUT/runtime"
  selected=$(select_tests) || exit 1
  # Each generated file of the top level compiles on its own. Grouped, the
  # evaluation code of the RTL filled one file that took 20 minutes on one core.
  build top "$JOBS" "" -O1 --output-groups 0 "$selected" +define+HS_CFG_PNR dv/coverage/testbench.vlt -f dv/coverage/cover.f &
  top_build=$!
  status=0
  for unit in "${units[@]}"; do
    level=-O0
    [ -e "dv/unit/$unit/seeds" ] && level=-Og
    build "unit_$unit" 2 "$OUT/runtime" "$level" --output-groups 2 -f "dv/unit/$unit/files.f" || status=1
  done
  wait $top_build || status=1
  [ $status -eq 0 ] || exit 1
fi
built=$(date +%s)
[ "$STEPS" = build ] && exit 0

# Runs. make ci builds beside the other checks and starts here afterwards.
rm -rf "$OUT/data" "$OUT/logs/runs" "$OUT"/logs/*.*.log
mkdir -p "$OUT/data"

# Runs, JOBS at a time, the longer top-level ones first. Lines are "binary
# name seed tag plusargs".
jobs_file="$OUT/logs/jobs"
: > "$jobs_file"
awk '!/^#/ && NF && !seen[$1]++' dv/tests_pnr.list dv/regress_pnr.list |
  while read -r name seed tag; do
    echo "top $name $seed ${tag:--} +TEST=$name +SEED=$seed" >> "$jobs_file"
  done
for unit in "${units[@]}"; do
  tag=-
  grep -qx "unit_$unit" dv/coverage/known.txt && tag=known
  for seed in 1 $(sed -e 's/#.*//' "dv/unit/$unit/seeds" 2>/dev/null | awk 'NF && $1 != 1 { print $1 }'); do
    echo "unit_$unit unit_$unit $seed $tag" >> "$jobs_file"
  done
done

run_one() {
  local binary=$1 name=$2 seed=$3 tag=$4
  shift 4
  local log="$OUT/logs/$name.$seed.log"
  "$OUT/obj_$binary/tb" "$@" +verilator+seed+"$seed" +verilator+rand+reset+2 \
    +verilator+coverage+file+"$OUT/data/$name.$seed.dat" > "$log" 2>&1
  if grep -q "^TEST PASSED" "$log" && [ -s "$OUT/data/$name.$seed.dat" ]; then
    echo "PASS $name seed $seed"
  elif [ "$tag" = known ]; then
    echo "KNOWN-ISSUE $name seed $seed ($log)"
  else
    echo "FAIL $name seed $seed ($log)"
  fi
}
export -f run_one
export OUT

xargs -P "$JOBS" -L 1 bash -c 'run_one "$@"' _ < "$jobs_file" | tee "$OUT/logs/runs"
ran=$(date +%s)

fail=0
grep -q "^FAIL" "$OUT/logs/runs" && fail=1
# A known-issue run that stops on its failure writes no data
expected=$(( $(wc -l < "$jobs_file") - $(grep -c '^KNOWN-ISSUE' "$OUT/logs/runs") ))
found=$(find "$OUT/data" -name '*.dat' -size +0 | wc -l)
if [ "$found" -ne "$expected" ]; then
  echo "coverage: $found of $expected runs wrote coverage data"
  fail=1
fi

# Merge and report
if ! "$VERILATOR_COVERAGE" --write "$OUT/merged.dat" "$OUT"/data/*.dat > "$OUT/logs/merge.log" 2>&1; then
  cat "$OUT/logs/merge.log"
  echo "coverage: merge failed"
  exit 1
fi
rm -rf "$OUT/annotate"
"$VERILATOR_COVERAGE" --annotate "$OUT/annotate" --annotate-min 1 "$OUT/merged.dat" > /dev/null 2>&1

python3 dv/coverage/report.py --data "$OUT/merged.dat" --files rtl/hs_llc.f \
  --exclusions dv/coverage/exclusions.txt --plan dv/coverage/cover_plan.txt \
  --uncovered "$OUT/uncovered.txt"
report=$?

done_at=$(date +%s)
echo "uncovered lines and branches: $OUT/uncovered.txt"
echo "time: build $((built - start)) s, runs $((ran - built)) s, report $((done_at - ran)) s"
[ $fail -ne 0 ] && echo "coverage: a run failed or wrote no coverage data"
[ $fail -eq 0 ] && [ $report -eq 0 ]
