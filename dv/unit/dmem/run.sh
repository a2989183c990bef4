#!/usr/bin/env bash
set -u

build_root=${BUILD_ROOT:-build/dmemver}
output=$build_root/unit_dmem
unit=dv/unit/dmem
sources=(
  rtl/fbd_pkg.sv
  rtl/dmem/fbd_dmem_pkg.sv
  rtl/common/fbd_clock_gate.sv
  rtl/common/fbd_ram_sp.sv
)
for file in rtl/dmem/*.sv; do
  case $file in
    *_pkg.sv) ;;
    *) sources+=("$file") ;;
  esac
done
sources+=(dv/sva/fbd_dmem_checker.sv dv/sva/fbd_dmem_cover.sv)
harness=(
  "$(pwd)/$unit/fbd_dmem_tb.cpp"
  "$(pwd)/$unit/arbiter_model.cpp"
  "$(pwd)/$unit/transaction_checker.cpp"
)

passed=0
failed=0
status=0

for lanes in 32 16; do
  name=lanes$lanes
  directory=$output/$name
  mkdir -p "$directory"

  if ! ${VERILATOR:-verilator} --cc --exe --build -j 4 --assert -Wall \
    --x-assign unique --x-initial unique \
    -GLANES="$lanes" \
    --top-module fbd_dmem --Mdir "$directory" -o Vfbd_dmem \
    -CFLAGS "-O1 -std=c++17 -DTB_RESET=rst_n -DTB_LANES=$lanes -I$(pwd)/$unit" \
    "$unit/lint_waivers.vlt" "${sources[@]}" "${harness[@]}" \
    >"$directory/build.log" 2>&1; then
    echo "dmem $name: build failed, see $directory/build.log"
    tail -20 "$directory/build.log"
    failed=$((failed + 1))
    status=1
    continue
  fi

  "$directory/Vfbd_dmem" +verilator+rand+reset+2 +verilator+seed+$lanes >"$directory/run.log" 2>&1
  code=$?
  grep -v '^- pass' "$directory/run.log" | tail -60
  summary=$(grep -E '^dmem: [0-9]+ passed, [0-9]+ failed$' "$directory/run.log")
  if [ -z "$summary" ]; then
    echo "dmem $name: no summary line (exit $code)"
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

echo "dmem: $passed passed, $failed failed"
exit $status
