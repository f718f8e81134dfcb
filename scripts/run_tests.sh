#!/usr/bin/env bash
# run every test target, several at a time, log each, and print one summary line
# targets named in dv/known_failures.txt are known issues: they run and are reported, but do not fail the run
# TEST_TARGETS picks a subset, and COVERAGE=1 runs instrumented builds that leave their data in KB_COVERAGE_DIR
build=${BUILD:-build}
half=$(( $(nproc) / 2 ))
[ $half -gt 0 ] || half=1
jobs=${TEST_JOBS:-$half}
logs=$build/logs
mkdir -p "$logs"
known=dv/known_failures.txt
# builds of one target that may run at once
target_jobs=${TARGET_JOBS:-$(( half < 3 ? half : 3 ))}

# data of an earlier run would mix with this one
if [ -n "${COVERAGE:-}" ]; then
  if [ -z "${KB_COVERAGE_DIR:-}" ]; then
    echo "COVERAGE is set but KB_COVERAGE_DIR is not: run through make"
    exit 1
  fi
  rm -rf "$KB_COVERAGE_DIR"
  mkdir -p "$KB_COVERAGE_DIR"
fi

# every test make is a fresh one, so a caller's jobserver does not limit it
unset MAKEFLAGS MFLAGS MAKELEVEL

run_one() {
  target=$1
  start=$(date +%s)
  if make -s -j"$target_jobs" "$target" > "$logs/$target.log" 2>&1; then
    status=pass
  else
    status=fail
  fi
  echo "$status $(( $(date +%s) - start ))" > "$logs/$target.status"
}

targets=${TEST_TARGETS:-$(make -s list-tests)}
rm -f "$logs"/*.status

# the top-level cases share one build, so they run one after another in a single job
run_group() {
  for target in "$@"; do
    run_one "$target"
  done
}

# the targets that build several sizes start first
top_targets=""
slow_targets=""
unit_targets=""
for target in $targets; do
  case $target in
    test-top-*) top_targets="$top_targets $target" ;;
    test-supd | test-sched | test-wmem) slow_targets="$slow_targets $target" ;;
    *) unit_targets="$unit_targets $target" ;;
  esac
done
unit_targets="$slow_targets $unit_targets"

# run in parallel, at most $jobs at a time
running=0
if [ -n "$top_targets" ]; then
  run_group $top_targets &
  running=1
fi
for target in $unit_targets; do
  run_one "$target" &
  running=$((running + 1))
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

passed=0
failed=0
known_failed=0
for target in $targets; do
  if [ -f "$logs/$target.status" ]; then
    read -r status took < "$logs/$target.status"
  else
    status=fail
    took=0
  fi
  if [ -f "$known" ] && grep -q "^$target[[:space:]]" "$known"; then
    if [ "$status" = pass ]; then
      passed=$((passed + 1))
      echo "PASS  $target (${took}s) is listed as a known failure and now passes: take it off $known"
    else
      known_failed=$((known_failed + 1))
      echo "KNOWN $target (${took}s) fails as listed in $known"
    fi
  elif [ "$status" = pass ]; then
    passed=$((passed + 1))
    echo "PASS  $target (${took}s)"
  else
    failed=$((failed + 1))
    echo "FAIL  $target (${took}s), last lines of $logs/$target.log:"
    tail -20 "$logs/$target.log" | sed 's/^/      /'
  fi
done
echo "known failures: $known_failed"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
