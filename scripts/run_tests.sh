#!/usr/bin/env bash
# runs each named test target, a few at once, and prints the tally
# KNOWN_FAILS names tests that fail for a listed known issue; they run and are
# reported, but do not fail the run
set -u
jobs=${TEST_JOBS:-$(nproc)}
mkdir -p build/logs
rm -f build/logs/*.status

run_one() {
  if make --no-print-directory "test-$1" >"build/logs/$1.log" 2>&1; then
    echo pass >"build/logs/$1.status"
  else
    echo fail >"build/logs/$1.status"
  fi
}
export -f run_one
printf '%s\n' "$@" | xargs -P "$jobs" -I{} bash -c 'run_one {}'

passed=0
failed=0
known=()
for t in "$@"; do
  status=$(cat "build/logs/$t.status" 2>/dev/null || echo fail)
  if [ "$status" = pass ]; then
    echo "PASS $t"
    passed=$((passed + 1))
  elif [[ " ${KNOWN_FAILS:-} " == *" $t "* ]]; then
    echo "KNOWN FAIL $t (build/logs/$t.log)"
    known+=("$t")
  else
    echo "FAIL $t (build/logs/$t.log)"
    tail -n 20 "build/logs/$t.log" | sed 's/^/    /'
    failed=$((failed + 1))
  fi
done
[ "${#known[@]}" -eq 0 ] || echo "known failures, listed in the README: ${known[*]}"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
