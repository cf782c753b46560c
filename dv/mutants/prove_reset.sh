#!/usr/bin/env bash
# Prove a reset-value mutant sequentially equivalent to the RTL: "prove_reset.sh [--full] [--rewritten] ID"
set -euo pipefail
cd "$(dirname "$0")/../.."

root=$PWD
defines=(-DHS_CFG_FORMAL -DHS_NO_ASSERT)
build="proof build"
suffix=""
rewritten=0
while [[ ${1:-} == --* ]]; do
  case $1 in
    --full)
      defines=(-DHS_NO_ASSERT)
      build="full build"
      suffix=-full
      ;;
    --rewritten) rewritten=1 ;;
    *) echo "prove_reset.sh: unknown option $1"; exit 1 ;;
  esac
  shift
done
id=$1
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
[ -n "$row" ] || { echo "prove_reset.sh: no row $id"; exit 1; }
IFS=$'\t' read -r _ file line old new _ <<<"$row"

# The drawn line, or the only line that still holds the old text
line=$(OLD_TEXT="$old" awk -v n="$line" '
  { t = $0; sub(/^[ \t]+/, "", t); sub(/[ \t]+$/, "", t) }
  t == ENVIRON["OLD_TEXT"] { hits++; last = NR; if (NR == n) exact = NR }
  END { if (exact) print exact; else if (hits == 1) print last }' "$file")
[ -n "$line" ] || { echo "prove_reset.sh: $id is stale"; exit 1; }
module=$(awk -v n="$line" 'NR <= n && $1 == "module" { m = $2 } END { sub(/[^A-Za-z0-9_].*/, "", m); print m }' "$file")
[ -n "$module" ] || { echo "prove_reset.sh: no module above line $line of $file"; exit 1; }
mutant=${module}_mutant

# Gate: the one file with its line changed and its module renamed
dir=$root/build/mutants/prove_reset/$id$suffix
rm -rf "$dir"
mkdir -p "$dir"
indent=$(sed -n "${line}p" "$file" | sed 's/[^[:space:]].*//')
NEW_LINE="$indent$new" awk -v n="$line" -v from="$module" -v to="$mutant" '
  NR == n { print ENVIRON["NEW_LINE"]; next }
  $1 == "module" && $2 == from { sub(from, to) }
  { print }' "$file" >"$dir/gate.sv"
grep -q "^module $mutant\$" "$dir/gate.sv" || { echo "prove_reset.sh: cannot rename $module"; exit 1; }

sources=$(grep -v '^+' rtl/hs_llc.f | sed "s|^rtl/|$root/rtl/|" | tr '\n' ' ')

# Ports and state of the module as built, leaving out the mutated register
register=$(sed -n 's/^\([A-Za-z_][A-Za-z0-9_]*\) *<=.*/\1/p' <<<"$old")
[ -n "$register" ] || { echo "prove_reset.sh: $id assigns no register"; exit 1; }
yosys -q -p "read_slang ${defines[*]} -I $root/rtl $sources --top $module; write_json $dir/ports.json;
  proc; flatten;
  tee -q -o $dir/reset.list select -list t:\$aldff t:\$adff t:\$adffe;
  tee -q -o $dir/plain.list select -list t:\$dff t:\$dffe m:*" >"$dir/yosys.log" 2>&1 ||
  { cat "$dir/yosys.log"; exit 1; }
jq -r --arg m "$module" '.modules[$m].ports | to_entries[] | "\(.key) \(.value.direction) \(.value.bits | length)"' \
  "$dir/ports.json" >"$dir/ports.txt"
grep -q '^clk_i input 1$' "$dir/ports.txt" && grep -q '^rst_ni input 1$' "$dir/ports.txt" ||
  { echo "prove_reset.sh: $module has no clk_i and rst_ni"; exit 1; }
for list in reset plain; do
  sed "s|^$module/||; s|^\\\$driver\\\$||" "$dir/$list.list" | { grep -v '\$' || true; } |
    { grep -vx "$register" || true; } | sort -u >"$dir/$list.txt"
done
grep -q . "$dir/reset.txt" || { echo "prove_reset.sh: no reset registers found in $module"; exit 1; }

# Miter: both modules on the same free inputs and one reset, which is asserted
# in the first cycle and free afterwards. Registers without a reset (data and
# RAM contents) start equal in both copies, because a difference there is not
# the mutant's. Every output and every register but the mutated one is
# asserted equal, which gives the induction its invariant. With --rewritten
# the mutated register is asserted equal too, from the second cycle after a
# reset on, for a register that is written on every clock edge.
awk -v gold="$module" -v gate="$mutant" -v register="$register" -v rewritten=$rewritten '
  FNR == 1 { part++ }
  part == 1 { n++; name[n] = $1; dir[n] = $2; width[n] = $3 }
  part == 2 { reset[++r] = $1 }
  part == 3 { plain[++p] = $1 }
  END {
    print "module hs_reset_miter ("
    sep = ""
    for (i = 1; i <= n; i++) if (dir[i] == "input") {
      printf "%s    input logic [%d:0] %s", sep, width[i] - 1, name[i]
      sep = ",\n"
    }
    print "\n);\n"
    for (i = 1; i <= n; i++) if (dir[i] == "output") {
      printf "  logic [%d:0] gold_%s;\n  logic [%d:0] gate_%s;\n", width[i] - 1, name[i], width[i] - 1, name[i]
    }
    for (side = 0; side < 2; side++) {
      printf "\n  %s %s (\n", side ? gate : gold, side ? "gate" : "gold"
      sep = ""
      for (i = 1; i <= n; i++) {
        net = dir[i] == "input" ? name[i] : (side ? "gate_" : "gold_") name[i]
        printf "%s      .%s(%s)", sep, name[i], net
        sep = ",\n"
      }
      print "\n  );"
    }
    print "\n  logic first_q = 1'\''b1;\n"
    print "  always_ff @(posedge clk_i) begin\n    first_q <= 1'\''b0;\n  end\n"
    print "  always_comb begin\n    if (first_q) begin\n      assume (!rst_ni);"
    for (i = 1; i <= p; i++) printf "      assume (gold.%s == gate.%s);\n", plain[i], plain[i]
    print "    end\n  end\n"
    if (rewritten) {
      print "  logic reset_q;\n"
      print "  always_ff @(posedge clk_i) begin\n    reset_q <= !rst_ni;\n  end\n"
      print "  always_comb begin\n    if (rst_ni && !reset_q && !first_q) begin"
      printf "      assert (gold.%s == gate.%s);\n", register, register
      print "    end\n  end\n"
    }
    print "  always_comb begin"
    for (i = 1; i <= n; i++) if (dir[i] == "output") {
      printf "    equal_%s: assert (gold_%s == gate_%s);\n", name[i], name[i], name[i]
    }
    for (i = 1; i <= r; i++) printf "    assert (gold.%s == gate.%s);\n", reset[i], reset[i]
    for (i = 1; i <= p; i++) printf "    assert (gold.%s == gate.%s);\n", plain[i], plain[i]
    print "  end\n\nendmodule"
  }' "$dir/ports.txt" "$dir/reset.txt" "$dir/plain.txt" >"$dir/hs_reset_miter.sv"

# Unbounded proof by k-induction
cat >"$dir/$id.sby" <<EOF
[options]
mode prove
depth ${RESET_PROOF_DEPTH:-2}

[engines]
smtbmc bitwuzla

[script]
read_slang ${defines[*]} -I $root/rtl $sources $dir/gate.sv $dir/hs_reset_miter.sv --top hs_reset_miter
prep -top hs_reset_miter
EOF

cd "$dir"
start=$SECONDS
if timeout 1200 sby -f "$id.sby" >sby.log 2>&1; then
  echo "$id: $module equivalent after reset ($build, smtbmc bitwuzla k-induction, $((SECONDS - start)) s)"
else
  grep -E 'failed assertion|summary|Status' sby.log | tail -n 8
  echo "$id: not proved equivalent ($build)"
  exit 1
fi
