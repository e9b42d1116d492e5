#!/usr/bin/env bash
# Runs every test of a test list against one simulator binary and prints a summary
set -u

binary=$1
list=$2
known=$3
logdir=$4

mkdir -p "$logdir"
passed=0
failed=0
known_failed=0
failures=()

while read -r name args; do
  case "$name" in
    "" | \#*) continue ;;
  esac
  log="$logdir/$name.log"
  # shellcheck disable=SC2086
  timeout 300 "$binary" $args +verilator+rand+reset+2 >"$log" 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -q "^TEST PASSED $name" "$log"; then
    result=PASS
  else
    result=FAIL
  fi
  if grep -qx "$name" "$known"; then
    if [ $result = PASS ]; then
      echo "XPASS $name (listed as a known issue, now passes)"
      passed=$((passed + 1))
    else
      echo "KNOWN $name"
      known_failed=$((known_failed + 1))
    fi
    continue
  fi
  if [ $result = PASS ]; then
    echo "PASS  $name"
    passed=$((passed + 1))
  else
    echo "FAIL  $name (exit $status, log $log)"
    grep -m 3 -E "TEST FAILED|Error|Assertion|%Fatal" "$log" | sed 's/^/      /'
    failed=$((failed + 1))
    failures+=("$name")
  fi
done <"$list"

echo "known issues failing as listed: $known_failed"
echo "tests: $passed passed, $failed failed"
[ $failed -eq 0 ]
