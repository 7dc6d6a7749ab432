#!/usr/bin/env bash
# yosys elaboration check of the whole design: elab.sh <folder> <run name> <Z> [name=value ...]
set -uo pipefail
out=$1
run=$2
z=$3
shift 3
mkdir -p "$out"

libs=""
for lib in "$FLOW_HOME"/platforms/asap7/lib/NLDM/fake*.lib; do
  libs="$libs read_liberty -lib $lib;"
done
params="-G Z=$z"
for param in "$@"; do
  params="$params -G $param"
done
files=$(grep -v '^-' rtl/tvn_top.f | tr '\n' ' ')

if yosys -q -l "$out/$run.log" -p "
  $libs
  read_slang $params --top tvn_top $files;
  hierarchy -check -top tvn_top;
  proc;
  opt_clean;
  check -assert;
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
  stat -top tvn_top
" >/dev/null 2>&1; then
  echo "PASS elab Z=$z $* (no latch, loop, undriven or multiply driven net)"
else
  echo "FAIL elab Z=$z $* (see $out/$run.log)"
  grep -E "ERROR|Error|error:|Found and reported" "$out/$run.log" | head -n 10 | sed 's/^/    /'
fi
