#!/usr/bin/env bash
# Prove an MSHR file mutant equivalent inside the MSHR proof harness: "prove_harness.sh ID [REGISTER CONDITION]"
set -euo pipefail
cd "$(dirname "$0")/../.."

root=$PWD
id=$1
loose=${2:-}
condition=${3:-}
[ -z "$loose" ] || [ -n "$condition" ] || { echo "prove_harness.sh: $loose has no condition"; exit 1; }
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
[ -n "$row" ] || { echo "prove_harness.sh: no row $id"; exit 1; }
IFS=$'\t' read -r _ file line old new _ <<<"$row"
module=hs_mshr_file
[ "$file" = "rtl/$module.sv" ] || { echo "prove_harness.sh: $id is not in rtl/$module.sv"; exit 1; }
mutant=${module}_mutant

# The drawn line, or the only line that still holds the old text
line=$(OLD_TEXT="$old" awk -v n="$line" '
  { t = $0; sub(/^[ \t]+/, "", t); sub(/[ \t]+$/, "", t) }
  t == ENVIRON["OLD_TEXT"] { hits++; last = NR; if (NR == n) exact = NR }
  END { if (exact) print exact; else if (hits == 1) print last }' "$file")
[ -n "$line" ] || { echo "prove_harness.sh: $id is stale"; exit 1; }

# Gate: the one file with its line changed and its module renamed
dir=$root/build/mutants/prove_harness/$id
rm -rf "$dir"
mkdir -p "$dir"
indent=$(sed -n "${line}p" "$file" | sed 's/[^[:space:]].*//')
NEW_LINE="$indent$new" awk -v n="$line" -v from="$module" -v to="$mutant" '
  NR == n { print ENVIRON["NEW_LINE"]; next }
  $1 == "module" && $2 == from { sub(from, to) }
  { print }' "$file" >"$dir/gate.sv"
grep -q "^module $mutant\$" "$dir/gate.sv" || { echo "prove_harness.sh: cannot rename $module"; exit 1; }

# The harness's own build, from the prove task of its SymbiYosys file
defines=$(sed -n 's/^prove: read_slang \(.*\) -I rtl .*/\1/p' formal/mshr.sby)
sources=$(sed -n 's/^prove: read_slang .* -I rtl \(.*\) hs_fv_pkg.sv hs_fv_mshr.sv --top hs_fv_mshr$/\1/p' formal/mshr.sby |
  sed "s|rtl/|$root/rtl/|g")
[ -n "$defines" ] && [ -n "$sources" ] || { echo "prove_harness.sh: no prove task in formal/mshr.sby"; exit 1; }

# Ports and registers of the module as the harness builds it
yosys -q -p "read_slang $defines -I $root/rtl $sources --top $module; write_json $dir/ports.json;
  proc; flatten;
  tee -q -o $dir/reset.list select -list t:\$aldff t:\$adff t:\$adffe;
  tee -q -o $dir/plain.list select -list t:\$dff t:\$dffe;
  memory_collect; write_json $dir/flat.json" >"$dir/yosys.log" 2>&1 ||
  { cat "$dir/yosys.log"; exit 1; }
jq -r --arg m "$module" '.modules[$m].ports | to_entries[] | "\(.key) \(.value.direction) \(.value.bits | length)"' \
  "$dir/ports.json" >"$dir/ports.txt"
for list in reset plain; do
  sed "s|^$module/||; s|^\\\$driver\\\$||" "$dir/$list.list" | { grep -v '\$' || true; } | sort -u >"$dir/$list.txt"
done
grep -q . "$dir/reset.txt" || { echo "prove_harness.sh: no reset registers found in $module"; exit 1; }
jq -r --arg m "$module" '.modules[$m].cells[] | select(.type == "$mem_v2")
  | "\(.parameters.MEMID | ltrimstr("\\")) \(.parameters.SIZE | explode | reduce .[] as $c (0; . * 2 + $c - 48))"' \
  "$dir/flat.json" | sort -u >"$dir/memories.txt"
if [ -n "$loose" ]; then
  grep -qx "$loose" "$dir/reset.txt" || { echo "prove_harness.sh: no register $loose"; exit 1; }
  loose_width=$(jq -r --arg m "$module" --arg n "$loose" '.modules[$m].netnames[$n].bits | length' "$dir/flat.json")
fi

# Gate instance and checks, included by the harness under HS_FV_GATE. Inputs
# come from the original instance's ports. Registers without a reset and the
# memories start equal in both copies, because a difference there is not the
# mutant's. Every output, register and memory row is asserted equal, except
# that bit i of the loose register may differ where the condition holds.
awk -v gate="$mutant" -v loose="$loose" -v loose_width="${loose_width:-0}" -v condition="$condition" '
  FNR == 1 { part = FILENAME ~ /\/ports\.txt$/ ? 1 : FILENAME ~ /\/reset\.txt$/ ? 2 : FILENAME ~ /\/plain\.txt$/ ? 3 : 4 }
  part == 1 { n++; name[n] = $1; dir[n] = $2; width[n] = $3 }
  part == 2 { registers[++r] = $1 }
  part == 3 { registers[++r] = $1; plain[++p] = $1 }
  part == 4 { memories[++q] = $1; rows[q] = $2 }
  END {
    for (i = 1; i <= n; i++) if (dir[i] == "output") {
      printf "  logic [%d:0] gate_%s;\n", width[i] - 1, name[i]
    }
    printf "\n  %s u_gate (\n", gate
    sep = ""
    for (i = 1; i <= n; i++) {
      net = dir[i] == "input" ? "u_dut." name[i] : "gate_" name[i]
      printf "%s      .%s(%s)", sep, name[i], net
      sep = ",\n"
    }
    print "\n  );\n"
    print "  always_comb begin\n    if (first_q) begin"
    for (i = 1; i <= p; i++) printf "      assume (u_gate.%s == u_dut.%s);\n", plain[i], plain[i]
    for (i = 1; i <= q; i++) for (k = 0; k < rows[i]; k++) {
      printf "      assume (u_gate.%s[%d] == u_dut.%s[%d]);\n", memories[i], k, memories[i], k
    }
    print "    end\n  end\n"
    print "  always_comb begin"
    for (i = 1; i <= n; i++) if (dir[i] == "output") {
      printf "    equal_%s: assert (gate_%s == u_dut.%s);\n", name[i], name[i], name[i]
    }
    for (i = 1; i <= r; i++) if (registers[i] != loose) {
      printf "    assert (u_gate.%s == u_dut.%s);\n", registers[i], registers[i]
    }
    print "  end"
    for (i = 1; i <= q; i++) {
      printf "\n  for (genvar k = 0; k < %d; k++) begin : g_gate_memory_%d\n", rows[i], i
      print "    always_comb begin"
      printf "      assert (u_gate.%s[k] == u_dut.%s[k]);\n", memories[i], memories[i]
      print "    end\n  end"
    }
    if (loose != "") {
      printf "\n  for (genvar i = 0; i < %d; i++) begin : g_gate_loose\n", loose_width
      print "    always_comb begin"
      printf "      assert ((u_gate.%s[i] == u_dut.%s[i]) || (%s));\n", loose, loose, condition
      print "    end\n  end"
    }
  }' "$dir/ports.txt" "$dir/reset.txt" "$dir/plain.txt" "$dir/memories.txt" >"$dir/hs_fv_gate.svh"

# The harness with the gate, proved as its prove task is
depth=$(sed -n 's/^prove: depth //p' formal/mshr.sby)
engine=$(sed -n 's/^prove: //p' formal/mshr.sby | grep -v '^mode\|^depth\|^read_slang')
[ -n "$depth" ] && [ -n "$engine" ] || { echo "prove_harness.sh: no prove options in formal/mshr.sby"; exit 1; }
cat >"$dir/$id.sby" <<SBY
[options]
mode prove
depth $depth

[engines]
$engine

[script]
read_slang $defines -DHS_FV_GATE -I $root/rtl -I $dir -I $root/formal $sources $dir/gate.sv $root/formal/hs_fv_pkg.sv $root/formal/hs_fv_mshr.sv --top hs_fv_mshr
prep -top hs_fv_mshr
SBY

# What the run asserts, for its result line
claim="every output, register and memory row equal"
[ -z "$loose" ] || claim="$claim but $loose, whose bit i may differ where $condition"

cd "$dir"
start=$(date +%s)
if /usr/bin/time -f '%U %S' -o cpu.txt timeout 1800 sby -f "$id.sby" >sby.log 2>&1; then
  status=0
else
  status=$?
fi
# time puts a line about the exit status ahead of its figures on a failure
read -r user system < <(tail -n 1 cpu.txt) || true
run="$engine k-induction at depth $depth, $(($(date +%s) - start)) s, ${user:-?} s user and ${system:-?} s system"
if [ "$status" -eq 0 ]; then
  echo "$id: $module equivalent in the MSHR harness with $claim ($run)"
else
  grep -E 'failed assertion|summary|Status|ERROR' sby.log | tail -n 12
  echo "$id: not proved equivalent in the MSHR harness with $claim ($run)"
  exit 1
fi
