#!/usr/bin/env bash
# runs each named test target, keeps going on failure, prints the tally
# KNOWN_FAILS names tests that fail for a listed known issue; they run and are
# reported, but do not fail the run
set -u
passed=0
failed=0
known=()
mkdir -p build/logs
for t in "$@"; do
  if make --no-print-directory "test-$t" >"build/logs/$t.log" 2>&1; then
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
