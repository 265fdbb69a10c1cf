#!/usr/bin/env bash
set -u -o pipefail

build=$1
minimum=$2
shift 2
out=$build/coverage

mapfile -t runs < <(find "$build/test" -name coverage.dat | sort)
if [ ${#runs[@]} -eq 0 ]; then
  echo "coverage: no coverage.dat under $build/test, so run make test COVERAGE=1 first"
  exit 1
fi
rm -rf "$out" && mkdir -p "$out"
verilator_coverage --write "$out/runs.dat" "${runs[@]}" || exit 1

# one point per source location
# Unit tests and top-level runs name different instance paths for the same line, and each set of
# parameters gives the module a suffixed name, so both are dropped from line and branch points
# before they are summed again. Cover points keep theirs.
sep=$'\001'
sep2=$'\002'
grep -v "${sep}t${sep2}user" "$out/runs.dat" \
  | sed -E "s/${sep}h${sep2}[^${sep}']*//; s/(${sep}page${sep2}v_[a-z]+\/[A-Za-z0-9]+(_[A-Za-z0-9]+)*)__[^${sep}']*/\1/" \
  > "$out/flat.dat"
verilator_coverage --write "$out/merged.dat" "$out/flat.dat" || exit 1

# figures of one group of source files
summarize() {
  local name=$1 files=$2
  {
    head -n 1 "$out/merged.dat"
    grep -F -f <(sed "s/^/${sep}f${sep2}/; s/\$/${sep}/" "$files") "$out/merged.dat"
  } > "$out/$name.dat"
  mkdir -p "$out/annotate/$name"
  verilator_coverage --annotate "$out/annotate/$name" --annotate-min 1 "$out/$name.dat" \
    > "$out/$name.log" 2>&1 || { cat "$out/$name.log"; return 1; }
  awk -v name="$name" '
    function figure(text) { gsub(/ /, "", text); sub(/:/, "", text); sub(/\(/, " (", text); return text }
    $1 == "line" && $2 == ":" { line = figure(substr($0, index($0, ":"))) }
    $1 == "branch" && $2 == ":" { branch = figure(substr($0, index($0, ":"))) }
    END {
      if (line == "" || line ~ /\(0\/0\)/) { print name ": no coverage data"; exit 1 }
      printf "%-14s line %-20s branch %s\n", name, line, branch
    }' "$out/$name.log"
}

# whole design and each file list
status=0
echo "coverage of the RTL over ${#runs[@]} runs"
for list in "$@"; do
  name=$(basename "$list" .f)
  grep -E '\.sv\s*$' "$list" | sed 's/\s*$//' > "$out/$name.files"
  summarize "$name" "$out/$name.files" || status=1
done
echo rtl/mft_top.sv > "$out/top.files"
summarize top "$out/top.files" || status=1
find rtl -name '*.sv' | sort > "$out/design.files"
summarize design "$out/design.files" | tee "$out/design.summary" || status=1

for kind in line branch; do
  figure=$(sed -E "s/.* $kind ([0-9.]+)%.*/\1/" "$out/design.summary")
  if ! awk -v f="$figure" -v m="$minimum" 'BEGIN { exit !(f >= m) }'; then
    echo "coverage: $kind coverage of the design is below $minimum%"
    status=1
  fi
done

echo "cover points"
grep "${sep}t${sep2}user" "$out/runs.dat" | awk -F"$sep" -v pair="$sep2" '
  {
    count = $NF; sub(/.* /, "", count)
    for (i = 2; i <= NF; i++) { split($i, field, pair); key[field[1]] = field[2] }
    name = key["h"]; sub(/\047.*/, "", name); sub(/.*\.cp_/, "cp_", name)
    total[name] += count
  }
  END {
    for (name in total) printf "%-7s %-40s %d\n", total[name] ? "hit" : "MISSED", name, total[name]
  }' | sort -k2 | tee "$out/cover_points.txt"
if [ ! -s "$out/cover_points.txt" ]; then
  echo "coverage: no cover point was recorded, so no top-level run carried them"
  status=1
elif grep -q '^MISSED' "$out/cover_points.txt"; then
  status=1
fi

echo "uncovered lines are marked %000000 in $out/annotate"
exit $status
