#!/usr/bin/env bash
set -u

max_line=${1:-4096}
range_y=${2:-4}
seed=${3:-1}
if [ -n "${BUILD_ROOT:-}" ]; then
  build_root=$BUILD_ROOT/unit/tnr_motion
else
  build_root=build/tnr_motion
fi
directory=$build_root/m${max_line}r${range_y}
unit=dv/tnr/unit/motion
name="tnr_motion m${max_line} r${range_y} seed ${seed}"
sources=(
  rtl/tnr/fbd_tnr_pkg.sv
  rtl/common/fbd_clock_gate.sv
  rtl/common/fbd_ram_1r1w.sv
  rtl/tnr/fbd_tnr_motion_rows.sv
  rtl/tnr/fbd_tnr_motion_issue.sv
  rtl/tnr/fbd_tnr_motion_decide.sv
  rtl/tnr/fbd_tnr_motion_vectors.sv
  rtl/tnr/fbd_tnr_motion.sv
  dv/sva/fbd_tnr_motion_checker.sv
)
mkdir -p "$directory"

if ! ${VERILATOR:-verilator} --cc --exe --build -j 2 --assert -Wall \
  --x-assign unique --x-initial unique \
  -GMAX_LINE="$max_line" -GRANGE_Y="$range_y" \
  --top-module fbd_tnr_motion --Mdir "$directory" -o Vfbd_tnr_motion \
  -CFLAGS "-O1 -std=c++17 -I$(pwd)/$unit" \
  "$unit/lint_waivers.vlt" "${sources[@]}" "$(pwd)/$unit/fbd_tnr_motion_tb.cpp" \
  >"$directory/build.log" 2>&1; then
  tail -20 "$directory/build.log"
  echo "$name: FAIL (build, see $directory/build.log)"
  exit 1
fi

"$directory/Vfbd_tnr_motion" --max-line="$max_line" --range-y="$range_y" --seed="$seed" \
  +verilator+rand+reset+2 +verilator+seed+"$seed" >"$directory/run.log" 2>&1
code=$?
tail -20 "$directory/run.log"
if [ "$code" -eq 0 ] && grep -q '^tnr_motion: PASS, 0 failed checks$' "$directory/run.log"; then
  echo "$name: PASS"
  exit 0
fi
echo "$name: FAIL (exit $code, see $directory/run.log)"
exit 1
