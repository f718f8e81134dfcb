#!/bin/sh
# arguments: verifier, log, timeout in seconds, expected error. Without an
# expected error (or with "-") the run must finish clean, with one it must
# stop on it.
verifier=$1
log=$2
limit=$3
expect=$4
if [ "$expect" = "-" ]; then
  expect=
fi
name=$(basename "$verifier")

start=$(date +%s.%N)
timeout "$limit" "$verifier" >"$log" 2>&1
status=$?
end=$(date +%s.%N)
seconds=$(awk -v a="$start" -v b="$end" 'BEGIN { print b - a }')
states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, \([0-9]*\) rules fired.*/\1 states, \2 rules/p' "$log" | tail -n 1)

if [ "$status" -eq 124 ]; then
  echo "$name: FAIL, not finished within $limit s"
  exit 1
fi

if [ -z "$expect" ]; then
  if [ "$status" -eq 0 ] && grep -q "No error found" "$log"; then
    printf '%s: pass, %s, %.1f s\n' "$name" "$states" "$seconds"
    exit 0
  fi
  printf '%s: FAIL, %s, %.1f s\n' "$name" "$states" "$seconds"
  grep -E "failed|not hit|deadlock|error" "$log" | grep -v "states explored" | head -n 5
  exit 1
fi

if [ "$status" -ne 0 ] && grep -q -- "$expect" "$log"; then
  printf '%s: counterexample as expected (%s), %s, %.1f s\n' "$name" "$expect" "$states" "$seconds"
  exit 0
fi
printf '%s: FAIL, expected a counterexample on "%s", %s, %.1f s\n' "$name" "$expect" "$states" "$seconds"
exit 1
