#!/usr/bin/env bash
# usage: dv/mutants/run.sh [ID...]
# Runs every row of the mutant table whose unit is listed in units.txt, or only the rows named.
# A row that survives its test and has a proof in proofs/ is then proved equivalent by prove.sh.
set -uo pipefail
cd "$(dirname "$0")/../.."
table=dv/mutants/mutants.tsv
units=dv/mutants/units.txt
waivers=dv/mutants/waivers.tsv
out=build/mutants
jobs=${MUTANT_JOBS:-$(( ($(nproc) + 1) / 2 ))}
unset MAKEFLAGS MFLAGS MAKELEVEL
export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}

for file in "$table" "$units" "$waivers"; do
  [ -f "$file" ] || { echo "mutants: $file is missing"; exit 1; }
done
waived=$(grep -v -c -E '^(#|id\b|\s*$)' "$waivers")
if [ "$waived" -gt 2 ]; then
  echo "mutants: $waivers waives $waived rows, at most 2 are allowed"
  exit 1
fi

# plant the fault in a copy of rtl/ and run the row's test there
run_row() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6
  local dir=$out/$id
  rm -rf "$dir" && mkdir -p "$dir" && cp -r rtl "$dir/rtl"
  ln -s "$PWD/dv" "$PWD/tools" "$PWD/Makefile" "$dir/"
  if [ ! -f "dv/unit/$test/test.mk" ] && [ ! -f "dv/top/$test/test.mk" ]; then
    echo "no test" > "$dir/verdict"
    return
  fi
  if ! OLD=$old NEW=$new awk -v n="$line" '
      NR == n {
        text = $0; sub(/^ +/, "", text); sub(/ +$/, "", text)
        if (text == ENVIRON["OLD"]) { match($0, /^ */); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"]; done = 1 }
      }
      { print }
      END { exit !done }' "$file" > "$dir/$file.new"; then
    echo "line gone" > "$dir/verdict"
    return
  fi
  mv "$dir/$file.new" "$dir/$file"
  make -C "$dir" --no-print-directory "test-$test" > "$dir/make.log" 2>&1
  case $(cat "$dir/build/test/$test/result" 2>/dev/null) in
    pass) echo survived ;;
    fail*) echo killed ;;
    timeout) echo timeout ;;
    crash*) echo crash ;;
    *) echo "no build" ;;
  esac > "$dir/verdict"
  rm -rf "$dir/build/test/$test/obj"
  if [ "$(cat "$dir/verdict")" = survived ] && compgen -G "dv/mutants/proofs/$id.*" > /dev/null; then
    if dv/mutants/prove.sh "$id" "$dir"; then
      echo proved > "$dir/verdict"
      rm -rf "$dir/proof"
    fi
  fi
}

mkdir -p "$out"
ran=()
skipped=0
while IFS=$'\t' read -r id unit file line old new operator kind test; do
  [[ -z $id || $id == \#* || $id == id ]] && continue
  if [ $# -gt 0 ] && [[ " $* " != *" $id "* ]]; then
    continue
  fi
  if ! grep -q -x -F "$unit" "$units"; then
    skipped=$((skipped + 1))
    continue
  fi
  ran+=("$id")
  run_row "$id" "$file" "$line" "$old" "$new" "$test" &
  while [ "$(jobs -r -p | wc -l)" -ge "$jobs" ]; do
    wait -n
  done
done < "$table"
wait

# report
declare -A count
bad=0
for id in "${ran[@]}"; do
  verdict=$(cat "$out/$id/verdict" 2>/dev/null || echo "no verdict")
  reason=$(awk -F '\t' -v id="$id" '$1 == id { print $2 }' "$waivers")
  if [ "$verdict" = survived ] && [ -n "$reason" ]; then
    verdict=waived
    echo "waived   $id: $reason"
  elif [ "$verdict" != killed ] && [ "$verdict" != proved ]; then
    bad=1
    echo "$(printf '%-8s' "$verdict") $id, logs in $out/$id"
  fi
  count[$verdict]=$(( ${count[$verdict]:-0} + 1 ))
done
echo "mutants: ${#ran[@]} run, ${count[killed]:-0} killed, ${count[proved]:-0} proved," \
  "${count[survived]:-0} survived, ${count[waived]:-0} waived, ${count[no build]:-0} no build," \
  "${count[timeout]:-0} timeout, $(( ${#ran[@]} - ${count[killed]:-0} - ${count[proved]:-0} - ${count[survived]:-0} - ${count[waived]:-0} - ${count[no build]:-0} - ${count[timeout]:-0} )) other;" \
  "$skipped rows of units not in $units"
exit $bad
