#!/usr/bin/env bash
# Elaboration check with Yosys
set -euo pipefail
filelist=$1
out=$2
shift 2
mkdir -p "$(dirname "$out")"

# Take the named modules as black boxes, each of which must be checked in another run
blackbox=
for module in "$@"; do
  blackbox="$blackbox --blackboxed-module $module"
done
export TMPDIR=/tmp

# Declare the register-file macro as a black box
cat > "$out.macro.v" <<'V'
(* blackbox *)
module fakeregfile_64x64 (
    input wclk, input wen_in, input [5:0] waddr_in, input [63:0] wdata_in, input [63:0] wmask_in,
    input rclk, input ren_in, input [5:0] raddr_in, output [63:0] rdata_out
);
endmodule
V

# Read, elaborate and flatten, then fail on latches, loops and bad drivers
echo "elab: $filelist, black boxes: ${*:-none}"
yosys -q -l "$out.log" -p "
  read_slang -D SYNTHESIS -f $filelist $out.macro.v --top lk_hbmc $blackbox
  hierarchy -check -top lk_hbmc
  proc
  flatten
  opt_clean
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  check -assert
" >/dev/null || { echo "elab: FAILED, see $out.log"; grep -iE "error|warning|latch|loop|driver" "$out.log" | head -20; exit 1; }
echo "elab: $filelist clean"
