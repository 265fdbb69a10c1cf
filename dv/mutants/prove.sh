#!/usr/bin/env bash
# usage: dv/mutants/prove.sh ID DIR
# Proves the mutant of row ID, planted in DIR/rtl, equivalent to rtl/ with eqy, from the
# configuration proofs/ID.eqy, in which @GOLD@ and @GATE@ stand for the two rtl/ folders.
# Exit status 0 means proved.
set -uo pipefail
cd "$(dirname "$0")/../.."
id=$1
dir=$2
config=dv/mutants/proofs/$id.eqy
work=$PWD/$dir/proof
[ -f "$config" ] || exit 1
command -v eqy > /dev/null || { echo "mutants: eqy is not on PATH" >&2; exit 1; }
rm -rf "$work" && mkdir -p "$work"
sed -e "s|@GOLD@|$PWD/rtl|g" -e "s|@GATE@|$PWD/$dir/rtl|g" "$config" > "$work/$id.eqy"
(cd "$work" && eqy -j 2 -f "$id.eqy" > eqy.log 2>&1) && grep -q 'DONE (PASS' "$work/eqy.log"
