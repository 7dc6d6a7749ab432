#!/usr/bin/env bash
# yosys elaboration check of the whole design at one circulant size
set -euo pipefail
z=$1
out=build/elab
mkdir -p "$out"
libs=""
for lib in "$FLOW_HOME"/platforms/asap7/lib/NLDM/fake*.lib; do
  libs="$libs read_liberty -lib $lib;"
done
files=$(grep -v '^-' rtl/tvn_top.f | tr '\n' ' ')
yosys -q -l "$out/z$z.log" -p "
  $libs
  read_slang -G Z=$z -G EnableBitFlip=1 --top tvn_top $files;
  hierarchy -check -top tvn_top;
  proc;
  opt_clean;
  check -assert;
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr;
  stat -top tvn_top
" >/dev/null
grep -E "Found and reported|problems" "$out/z$z.log" || true
echo "elab Z=$z: no latch, loop, undriven or multiply driven net"
