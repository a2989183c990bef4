#!/usr/bin/env bash
set -u

max_line=${1:-4096}
range_y=${2:-4}
seed=${3:-1}

build_root=${BUILD_ROOT:-build/tnr_cache}
unit=dv/tnr/unit/cache
directory=$build_root/unit/tnr_cache/m${max_line}r${range_y}
sources=(
  rtl/tnr/fbd_tnr_pkg.sv
  rtl/common/fbd_clock_gate.sv
  rtl/common/fbd_ram_sp.sv
  rtl/tnr/fbd_tnr_cache_request.sv
  rtl/tnr/fbd_tnr_cache_bank.sv
  rtl/tnr/fbd_tnr_cache_shifter.sv
  rtl/tnr/fbd_tnr_cache.sv
  dv/sva/fbd_tnr_cache_checker.sv
)

mkdir -p "$directory"

if ! ${VERILATOR:-verilator} --cc --exe --build -j 2 --assert -Wall \
  --x-assign unique --x-initial unique \
  -GMAX_LINE="$max_line" -GRANGE_Y="$range_y" \
  --top-module fbd_tnr_cache --Mdir "$directory" -o Vfbd_tnr_cache \
  -CFLAGS "-O1 -std=c++17 -DTB_MAX_LINE=$max_line -DTB_RANGE_Y=$range_y" \
  "$unit/lint_waivers.vlt" rtl/tnr/lint_waivers.vlt "${sources[@]}" "$(pwd)/$unit/fbd_tnr_cache_tb.cpp" \
  >"$directory/build.log" 2>&1; then
  tail -20 "$directory/build.log"
  echo "tnr_cache m${max_line}r${range_y}: build failed"
  echo FAIL
  exit 1
fi

"$directory/Vfbd_tnr_cache" +verilator+rand+reset+2 +verilator+seed+"$seed" +seed="$seed" \
  >"$directory/run.log" 2>&1
code=$?
grep -E '^(FAIL |tnr_cache )|Assertion|%Error' "$directory/run.log" | head -30

# a run without its summary line or with a non-zero exit is a failure
if [ "$code" -ne 0 ] || ! grep -qE '^tnr_cache .*: [0-9]+ reads, .* 0 failures$' "$directory/run.log" ||
  [ "$(tail -n 1 "$directory/run.log")" != PASS ]; then
  echo FAIL
  exit 1
fi
echo PASS
