#!/bin/sh
# run every test target, log each, and print one summary line
# targets named in dv/known_failures.txt are known issues: they run and are reported, but do not fail the run
build=${BUILD:-build}
logs=$build/logs
mkdir -p "$logs"
known=dv/known_failures.txt
passed=0
failed=0
known_failed=0
known_passed=0
failures=""
for target in $(make -s list-tests); do
  start=$(date +%s)
  if make -s "$target" > "$logs/$target.log" 2>&1; then
    status=pass
  else
    status=fail
  fi
  took=$(( $(date +%s) - start ))
  if [ -f "$known" ] && grep -q "^$target[[:space:]]" "$known"; then
    if [ $status = pass ]; then
      known_passed=$((known_passed + 1))
      echo "PASS  $target (${took}s) listed as a known failure: remove it from $known"
      failed=$((failed + 1))
      failures="$failures $target"
    else
      known_failed=$((known_failed + 1))
      echo "KNOWN $target (${took}s) fails as listed in $known"
    fi
    continue
  fi
  if [ $status = pass ]; then
    passed=$((passed + 1))
    echo "PASS  $target (${took}s)"
  else
    failed=$((failed + 1))
    failures="$failures $target"
    echo "FAIL  $target (${took}s), last lines of $logs/$target.log:"
    tail -20 "$logs/$target.log" | sed 's/^/      /'
  fi
done
echo "known failures: $known_failed"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
