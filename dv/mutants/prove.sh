#!/usr/bin/env bash
# ----------------------------------------------------------------------------
# prove.sh
# Equivalence proof of one mutant with eqy
# ----------------------------------------------------------------------------
set -euo pipefail
export LC_ALL=C

root=$(cd "$(dirname "$0")/../.." && pwd)
table=$root/dv/mutants/mutants.tsv
out=${MUTANT_BUILD:-$root/build/mutants}

[ "$#" -eq 1 ] || {
  echo "usage: prove.sh id" >&2
  exit 2
}
id=$1

IFS=$'\t' read -r _ file line old new _ _ _ status < <(awk -F'\t' -v id="$id" '$1 == id' "$table")
[ -n "${file:-}" ] || {
  echo "prove.sh: no row $id" >&2
  exit 1
}

# The row names its proof, and eqy is the only prover run here
read -r marked prover proof _ <<<"$status"
[ "$marked" = equivalent ] && [ "$prover" = eqy ] && [ -n "${proof:-}" ] || {
  echo "prove.sh: row $id is not marked 'equivalent eqy <file>'" >&2
  exit 1
}
config=$root/$proof
[ -f "$config" ] || {
  echo "prove.sh: no $config" >&2
  exit 1
}

# The proof must read the mutated file into the gate design, and must not
# take the module of that file as a black box
module=$(basename "$file" .sv)
gate_read=$(awk '/^\[/ { gate = ($0 == "[gate]"); next } gate && /^read_/' "$config")
grep -q "gate/${file#rtl/}" <<<"$gate_read" || {
  echo "prove.sh: $config does not read gate/${file#rtl/}" >&2
  exit 1
}
if grep -Eq -- "--blackboxed-module +$module( |$)" "$config"; then
  echo "prove.sh: $config takes the mutated module $module as a black box" >&2
  exit 1
fi

# Gold is rtl/ as it stands, gate is the same tree with the one line replaced
work=$out/eqy-$id
rm -rf "$work"
mkdir -p "$work/gate"
cp -a "$root/rtl" "$work/gold"
cp -a "$root/rtl/." "$work/gate/"
original=$(sed -n "${line}p" "$root/$file")
squeeze() { tr -s ' ' <<<"$1" | sed -e 's/^ //' -e 's/ $//'; }
[ "$(squeeze "$original")" = "$(squeeze "$old")" ] || {
  echo "prove.sh: line $line of $file no longer reads as the table says" >&2
  exit 1
}
LINE_TEXT="${original%%[! ]*}$new" awk -v at="$line" \
  'NR == at { print ENVIRON["LINE_TEXT"]; next } { print }' "$root/$file" >"$work/gate/${file#rtl/}"

cd "$work"
eqy -j 2 -f "$config" >eqy.log 2>&1 || {
  tail -5 eqy.log >&2
  echo "prove.sh: $id not proved, see $work/eqy.log" >&2
  exit 1
}
grep -q "Successfully proved designs equivalent" eqy.log || {
  echo "prove.sh: $id not proved, see $work/eqy.log" >&2
  exit 1
}
echo "prove.sh: $id proved equivalent"
