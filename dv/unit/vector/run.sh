#!/usr/bin/env bash
set -u

build_root=${BUILD_ROOT:-build/vector}
output=$build_root/unit_vector
unit=dv/unit/vector
sources=(
  rtl/fbd_pkg.sv
  rtl/common/fbd_clock_gate.sv
  rtl/core/fbd_vrf.sv
  rtl/core/fbd_dot_operands.sv
  rtl/core/fbd_valu.sv
  rtl/core/fbd_mac_lane.sv
  rtl/core/fbd_vector.sv
  dv/sva/fbd_vector_checker.sv
)

passed=0
failed=0
status=0

for lanes in 16 32; do
  for rows in 3 5 7; do
    name=lanes${lanes}_rows${rows}
    directory=$output/$name
    mkdir -p "$directory"

    if ! ${VERILATOR:-verilator} --cc --exe --build -j 4 --assert -Wall \
      --x-assign unique --x-initial unique \
      -GLANES=$lanes -GWIN_ROWS=$rows \
      --top-module fbd_vector --Mdir "$directory" -o Vfbd_vector \
      -CFLAGS "-O1 -DTB_LANES=$lanes -DTB_WIN_ROWS=$rows" \
      "$unit/lint_waivers.vlt" "${sources[@]}" "$(pwd)/$unit/fbd_vector_tb.cpp" \
      >"$directory/build.log" 2>&1; then
      echo "vector $name: build failed, see $directory/build.log"
      tail -20 "$directory/build.log"
      failed=$((failed + 1))
      status=1
      continue
    fi

    "$directory/Vfbd_vector" +verilator+rand+reset+2 +verilator+seed+$((lanes * 10 + rows)) \
      >"$directory/run.log" 2>&1
    code=$?
    cat "$directory/run.log" | grep -v '^- ' | tail -25
    summary=$(grep -E '^vector LANES=[0-9]+ WIN_ROWS=[0-9]+: [0-9]+ passed, [0-9]+ failed$' "$directory/run.log")
    if [ -z "$summary" ]; then
      echo "vector $name: no summary line (exit $code)"
      failed=$((failed + 1))
      status=1
      continue
    fi
    run_passed=$(echo "$summary" | sed -E 's/.*: ([0-9]+) passed, ([0-9]+) failed/\1/')
    run_failed=$(echo "$summary" | sed -E 's/.*: ([0-9]+) passed, ([0-9]+) failed/\2/')
    passed=$((passed + run_passed))
    failed=$((failed + run_failed))
    if [ "$code" -ne 0 ] || [ "$run_failed" -ne 0 ]; then
      status=1
      if [ "$run_failed" -eq 0 ]; then
        failed=$((failed + 1))
      fi
    fi
  done
done

echo "vector: $passed passed, $failed failed"
exit $status
