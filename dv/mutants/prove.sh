#!/usr/bin/env bash
# usage: dv/mutants/prove.sh ID DIR
# Proves the mutant of row ID, planted in DIR/rtl, equivalent to rtl/, either with eqy from
# proofs/ID.eqy or with the equivalence passes of yosys from proofs/ID.ys. In both, @GOLD@ and
# @GATE@ stand for the two rtl/ folders and @PROOFS@ for proofs/.
# A yosys proof suits a changed reset value. The register is left unmatched, and every signal
# matched by name is proved equal from the matched signals of the cycles before, first by SAT and
# then by induction. Where its copies differ for longer than those cycles, a hint wire bound into
# the module matches it only in the states where it must agree.
# Exit status 0 means proved.
set -uo pipefail
cd "$(dirname "$0")/../.."
id=$1
dir=$2
work=$PWD/$dir/proof
rm -rf "$work" && mkdir -p "$work"
fill() {
  sed -e "s|@GOLD@|$PWD/rtl|g" -e "s|@GATE@|$PWD/$dir/rtl|g" -e "s|@PROOFS@|$PWD/dv/mutants/proofs|g" \
    "$1" > "$2"
}

if [ -f "dv/mutants/proofs/$id.eqy" ]; then
  command -v eqy > /dev/null || { echo "mutants: eqy is not on PATH" >&2; exit 1; }
  fill "dv/mutants/proofs/$id.eqy" "$work/$id.eqy"
  (cd "$work" && eqy -j 2 -f "$id.eqy" > eqy.log 2>&1) && grep -q 'DONE (PASS' "$work/eqy.log"
elif [ -f "dv/mutants/proofs/$id.ys" ]; then
  command -v yosys > /dev/null || { echo "mutants: yosys is not on PATH" >&2; exit 1; }
  fill "dv/mutants/proofs/$id.ys" "$work/$id.ys"
  (cd "$work" && yosys -q -l yosys.log "$id.ys" > /dev/null 2>&1) && grep -q 'Equivalence successfully proven' "$work/yosys.log"
else
  exit 1
fi
