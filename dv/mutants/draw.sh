#!/usr/bin/env bash
# Draw one-line RTL mutants into mutants.tsv: "draw.sh" once, "draw.sh N" adds N
# rows, "draw.sh N BASE" adds N rows drawn only from lines added since commit BASE
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
count=${1:-30}
base=${2:-}

# Unit of a file and the test that should catch its faults. The RAM wrappers
# are left out: their simulation body is a plain array and the macro grid is
# never simulated.
unit_of() {
  case $1 in
    hs_ingress*) echo "ingress random" ;;
    hs_tag_*) echo "tag_pipe unit_tag_pipe" ;;
    hs_mshr_* | hs_offer* | hs_prefix_or* | hs_rr_arb*) echo "mshr unit_mshr" ;;
    hs_data_* | hs_secded_*) echo "data unit_data" ;;
    hs_evict*) echo "evict random" ;;
    hs_repl_* | hs_steal_*) echo "repl unit_repl" ;;
    hs_pred_* | hs_sampler*) echo "engine unit_engine" ;;
    hs_regs*) echo "regs unit_regs" ;;
    hs_atomic*) echo "atomic unit_alu" ;;
    hs_maint*) echo "maint maint_lines" ;;
    hs_llc*) echo "top random" ;;
  esac
}

# Reproducible byte stream for shuf
seeded() {
  openssl enc -aes-256-ctr -pass pass:"hs-llc-mutants-$1" -nosalt </dev/zero 2>/dev/null
}

# Candidate lines: unit, test, kind, file, line, operators, text
candidates() {
  local f unit test
  for f in rtl/hs_*.sv; do
    case $f in *_pkg.sv | rtl/hs_ram_*) continue ;; esac
    read -r unit test <<<"$(unit_of "$(basename "$f")")"
    awk -v unit="$unit" -v test="$test" -v file="$f" -f dv/mutants/mutate.awk "$f"
  done
}

# Line numbers that the work tree added since a commit, as file and line
added_since() {
  git diff -U0 "$1" -- 'rtl/hs_*.sv' | awk '
    /^\+\+\+ b\// { file = substr($0, 7); next }
    /^@@/ {
      split($3, a, ",")
      start = substr(a[1], 2) + 0
      n = (a[2] == "") ? 1 : a[2] + 0
      for (i = 0; i < n; i++) print file "\t" start + i
    }'
}

tmp=$(mktemp -d)
trap 'rm -rf "$tmp"' EXIT
candidates >"$tmp/all"

if [ -n "$base" ]; then
  git rev-parse --verify -q "$base^{commit}" >/dev/null || { echo "draw.sh: no commit $base"; exit 1; }
  added_since "$base" >"$tmp/added"
  awk -F'\t' 'NR == FNR { added[$1 "\t" $2] = 1; next } ($4 "\t" $5) in added' \
    "$tmp/added" "$tmp/all" >"$tmp/new"
  mv "$tmp/new" "$tmp/all"
  [ -s "$tmp/all" ] || { echo "draw.sh: no logic line added since $base"; exit 1; }
fi

# Later draws skip lines already in the table and continue its numbering
first=1
if [ -f "$table" ]; then
  [ $# -ge 1 ] || { echo "draw.sh: $table exists; give the number of rows to add"; exit 1; }
  awk -F'\t' '$1 ~ /^m[0-9]+$/ { print $2 "\t" $3 }' "$table" >"$tmp/taken"
  awk -F'\t' 'NR == FNR { taken[$0] = 1; next } !(($4 "\t" $5) in taken)' "$tmp/taken" "$tmp/all" >"$tmp/free"
  mv "$tmp/free" "$tmp/all"
  first=$(($(grep -oE '(^| )m[0-9]+' "$table" | tr -d ' m' | sed 's/^0*//' | sort -n | tail -1) + 1))
else
  {
    echo "# Deliberate test bugs: each row is a one-line fault planted in a copy of the RTL, never in rtl/, to check that the named test catches it. Rows were drawn by dv/mutants/draw.sh; later draws only add rows."
    printf 'id\tfile\tline\told\tnew\tkind\ttest\tstatus\n'
  } >"$table"
fi
round=$first

# Quotas in proportion to each unit's candidate lines (largest remainder),
# each split between control and data lines, odd ones alternating
awk -F'\t' -v n="$count" '
  { lines[$1]++; total++ }
  END {
    for (u in lines) {
      exact = n * lines[u] / total
      q[u] = int(exact)
      frac[u] = exact - q[u]
      given += q[u]
    }
    while (given < n) {
      best = ""
      for (u in lines) if (best == "" || frac[u] > frac[best] || (frac[u] == frac[best] && u < best)) best = u
      q[best]++; frac[best] = -1; given++
    }
    for (u in q) print u, q[u]
  }' "$tmp/all" | sort >"$tmp/quota"

extra=control
while read -r unit quota; do
  control=$((quota / 2))
  data=$((quota / 2))
  if [ $((quota % 2)) -eq 1 ]; then
    if [ $extra = control ]; then control=$((control + 1)); extra=data; else data=$((data + 1)); extra=control; fi
  fi
  for kind in control data; do
    want=${!kind}
    [ "$want" -gt 0 ] || continue
    awk -F'\t' -v u="$unit" -v k="$kind" '$1 == u && $3 == k' "$tmp/all" |
      shuf -n "$want" --random-source=<(seeded "$round-$unit-$kind") >>"$tmp/drawn"
  done
done <"$tmp/quota"

# One operator for each drawn line, then the rows in file order
id=$first
sort -t$'\t' -k4,4 -k5,5n "$tmp/drawn" | while IFS=$'\t' read -r unit test kind file line ops text; do
  op=$(tr ',' '\n' <<<"$ops" | shuf -n 1 --random-source=<(seeded "$file:$line"))
  new=$(printf '%s\n' "$text" | awk -v op="$op" -f dv/mutants/mutate.awk -v apply=1)
  printf 'm%02d\t%s\t%s\t%s\t%s\t%s\t%s\tdrawn\n' "$id" "$file" "$line" "$text" "$new" "$kind" "$test"
  id=$((id + 1))
done >>"$table"

echo "draw.sh: $(grep -c '^m[0-9]' "$table") rows in $table"
