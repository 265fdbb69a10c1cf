#!/usr/bin/env bash
# usage: dv/test_report.sh BUILD KNOWN_ISSUES TEST...
# Reads the result of every test and prints one line for each test that did not pass, then the
# count line. A failing test is waived only when the known-issues list names it together with the
# failures it is known for, and every failure line of its log matches one of them.
set -uo pipefail
build=$1
known=$2
shift 2

# harness checks, assertions and the reason a harness stopped early
failure_lines=' ERROR |%Error|%Fatal|stopped: '

pass=0
fail=0
waived=0
for test in "$@"; do
  result=$(cat "$build/test/$test/result" 2> /dev/null || echo "not run")
  line=$(awk -v test="$test" '$1 == test { print; exit }' "$known" 2> /dev/null)
  log=$build/test/$test/run.log

  if [ "$result" = pass ]; then
    pass=$((pass + 1))
    [ -n "$line" ] && echo "note: $test passes but is listed in $known"
    continue
  fi
  if [ -z "$line" ]; then
    fail=$((fail + 1))
    echo "FAILED: $test ($result), logs in $build/test/$test"
    continue
  fi

  # named failures: one or more /pattern/ fields after the test name
  rest=$(printf '%s\n' "${line#"$test"}" | sed -E 's/^ +//')
  named=$(printf '%s\n' "$rest" | grep -o -E '^(/[^/]+/( +|$))+' | grep -o -E '/[^/]+/' \
    | sed -E 's:^/::; s:/$::')
  reason=$(printf '%s\n' "$rest" | sed -E 's:^(/[^/]+/( +|$))+::')
  why=""
  if [ -z "$named" ]; then
    why="its line in $known names no failure"
  elif [ -z "$reason" ]; then
    why="its line in $known gives no reason"
  elif [[ "$result" != fail* ]]; then
    why="a listed test is waived only when it fails a check, not on '$result'"
  else
    seen=$(grep -E -- "$failure_lines" "$log" 2> /dev/null | grep -v -F 'stopped: too many errors')
    if [ -z "$seen" ]; then
      why="its log holds no failure line"
    else
      other=$(printf '%s\n' "$seen" | grep -v -E -f <(printf '%s\n' "$named"))
      if [ -n "$other" ]; then
        why="it failed on what its line does not name: $(printf '%s\n' "$other" | head -n 1)"
      fi
    fi
  fi
  if [ -n "$why" ]; then
    fail=$((fail + 1))
    echo "FAILED: $test ($result), listed, but $why; logs in $build/test/$test"
  else
    waived=$((waived + 1))
    echo "known issue: $test ($result): $reason"
  fi
done

if [ $# -eq 0 ]; then
  echo "no test found under dv/unit or dv/top"
  fail=$((fail + 1))
fi
echo "known issues failing: $waived"
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
