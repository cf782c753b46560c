#!/usr/bin/env bash
# Prove a surviving mutant equivalent to the RTL with eqy: "prove.sh ID [NET ...]"
set -euo pipefail
cd "$(dirname "$0")/../.."

root=$PWD
id=$1
shift
row=$(awk -F'\t' -v id="$id" '$1 == id' dv/mutants/mutants.tsv)
[ -n "$row" ] || { echo "prove.sh: no row $id"; exit 1; }
IFS=$'\t' read -r _ file line old new _ <<<"$row"
module=$(basename "$file" .sv)

# The drawn line, or the only line that still holds the old text
line=$(OLD_TEXT="$old" awk -v n="$line" '
  { t = $0; sub(/^[ \t]+/, "", t); sub(/[ \t]+$/, "", t) }
  t == ENVIRON["OLD_TEXT"] { hits++; last = NR; if (NR == n) exact = NR }
  END { if (exact) print exact; else if (hits == 1) print last }' "$file")
[ -n "$line" ] || { echo "prove.sh: $id is stale"; exit 1; }

# Gate: a copy of rtl/ with the one line changed
dir=$root/build/mutants/prove/$id
rm -rf "$dir"
mkdir -p "$dir/gate"
cp -r rtl "$dir/gate/"
indent=$(sed -n "${line}p" "$file" | sed 's/[^[:space:]].*//')
NEW_LINE="$indent$new" awk -v n="$line" 'NR == n { print ENVIRON["NEW_LINE"]; next } { print }' \
  "$file" >"$dir/gate/$file"

# The mutated net differs by construction, so it is left unmatched; by default
# that is the net the line assigns.
nets=("$@")
if [ ${#nets[@]} -eq 0 ]; then
  nets=("$(sed -n 's/^\(assign \)\{0,1\}\([A-Za-z_][A-Za-z0-9_]*\).*/\2/p' <<<"$old")")
fi

sources() {
  grep -v '^+' rtl/hs_llc.f | sed "s|^rtl/|$1/rtl/|" | tr '\n' ' '
}

{
  for side in gold gate; do
    base=$root
    [ $side = gate ] && base=$dir/gate
    echo "[$side]"
    echo "read_slang -DHS_NO_ASSERT --top $module -I $base/rtl $(sources "$base")"
    echo "prep -top $module"
    echo
  done
  echo "[match *]"
  for net in "${nets[@]}"; do
    echo "gold-nomatch $net"
    echo "gate-nomatch $net"
  done
  echo
  echo "[strategy sat]"
  echo "use sat"
  echo "depth 1"
} >"$dir/$id.eqy"

cd "$dir"
if timeout 600 eqy -j 2 -f "$id.eqy" >eqy.log 2>&1; then
  echo "$id: equivalent ($(grep -c 'Successfully proved equivalence of partition' eqy.log) partitions)"
else
  tail -n 5 eqy.log
  echo "$id: not proved equivalent"
  exit 1
fi
