#!/usr/bin/env bash
# runs each named test target, keeps going on failure, prints the tally
set -u
passed=0
failed=0
failures=()
mkdir -p build/logs
for t in "$@"; do
  if make --no-print-directory "test-$t" >"build/logs/$t.log" 2>&1; then
    echo "PASS $t"
    passed=$((passed + 1))
  else
    echo "FAIL $t (build/logs/$t.log)"
    tail -n 20 "build/logs/$t.log" | sed 's/^/    /'
    failed=$((failed + 1))
    failures+=("$t")
  fi
done
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
