#!/usr/bin/env bash
# Elaboration check with Yosys
set -euo pipefail
filelist=$1
out=$2
mkdir -p "$(dirname "$out")"
export TMPDIR=/tmp

# Read, elaborate and flatten, then fail on latches, loops and bad drivers
echo "elab: $filelist"
yosys -q -l "$out.log" -p "
  read_slang -D SYNTHESIS -f $filelist --top lk_hbmc
  hierarchy -check -top lk_hbmc
  proc
  flatten
  opt_clean
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  check -assert
" >/dev/null || { echo "elab: FAILED, see $out.log"; grep -iE "error|warning|latch|loop|driver" "$out.log" | head -20; exit 1; }
echo "elab: $filelist clean"
