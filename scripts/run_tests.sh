#!/usr/bin/env bash
# runs each named test target, a few at once, and prints the tally
# KNOWN_FAILS names tests that fail for a listed known issue; they run and are
# reported, but do not fail the run. TEST_FIRST names tests to start ahead of
# the others, because they run longest.
set -u
jobs=${TEST_JOBS:-$(nproc)}
build=${BUILD:-build}
logs=$build/logs
mkdir -p "$logs"
rm -f "$logs"/*.status "$logs"/*.seconds "$logs"/*.cpu

# wall seconds and processor seconds (user and system) of each test
run_one() {
  local begin=$SECONDS
  local TIMEFORMAT='%U %S'
  local status=0
  { time make --no-print-directory BUILD="$build" "test-$1" >"$logs/$1.log" 2>&1 || status=1; } 2>"$logs/$1.cpu"
  if [ "$status" -eq 0 ]; then
    echo pass >"$logs/$1.status"
  else
    echo fail >"$logs/$1.status"
  fi
  echo "$((SECONDS - begin)) s, cpu $(awk '{printf "%d", $1 + $2}' "$logs/$1.cpu") s" >"$logs/$1.seconds"
}
export -f run_one
export build logs

# long tests first, then the rest in their listed order
order=()
for t in ${TEST_FIRST:-}; do
  [[ " $* " == *" $t "* ]] && order+=("$t")
done
for t in "$@"; do
  [[ " ${order[*]:-} " == *" $t "* ]] || order+=("$t")
done
printf '%s\n' "${order[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one {}'

passed=0
failed=0
known=()
for t in "$@"; do
  status=$(cat "$logs/$t.status" 2>/dev/null || echo fail)
  seconds=$(cat "$logs/$t.seconds" 2>/dev/null || echo "? s")
  if [ "$status" = pass ]; then
    echo "PASS $t ($seconds)"
    passed=$((passed + 1))
  elif [[ " ${KNOWN_FAILS:-} " == *" $t "* ]]; then
    echo "KNOWN FAIL $t ($logs/$t.log)"
    known+=("$t")
  else
    echo "FAIL $t ($logs/$t.log)"
    tail -n 20 "$logs/$t.log" | sed 's/^/    /'
    failed=$((failed + 1))
  fi
done
[ "${#known[@]}" -eq 0 ] || echo "known failures, listed in the README: ${known[*]}"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
