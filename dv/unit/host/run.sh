#!/usr/bin/env bash
set -u

build_root=${BUILD_ROOT:-build/streamhost}
output=$build_root/unit_host
unit=dv/unit/host
sources=(
  rtl/fbd_pkg.sv
  rtl/host/fbd_axil_slave.sv
  rtl/host/fbd_host_imem.sv
  rtl/host/fbd_host_dmem.sv
  rtl/host/fbd_host_ctrl_regs.sv
  rtl/host/fbd_host_dma_regs.sv
  rtl/host/fbd_host_regs.sv
  rtl/host/fbd_host.sv
  dv/sva/fbd_axil_checker.sv
  dv/sva/fbd_host_checker.sv
  dv/sva/fbd_host_imem_checker.sv
  dv/sva/fbd_host_gamma_checker.sv
)

passed=0
failed=0
status=0

for config in "32 5 4096" "16 3 2048" "32 7 8192"; do
  read -r lanes rows line <<<"$config"
  name=lanes${lanes}_rows${rows}_line${line}
  directory=$output/$name
  mkdir -p "$directory"

  # the cycle counter is preset through its flops, hence public signals
  if ! ${VERILATOR:-verilator} --cc --exe --build -j 2 --assert -Wall --public-flat-rw \
    --x-assign unique --x-initial unique \
    -GLANES="$lanes" -GWIN_ROWS="$rows" -GMAX_LINE="$line" \
    --top-module fbd_host --Mdir "$directory" -o Vfbd_host \
    -CFLAGS "-O1 -std=c++17 -DTB_LANES=$lanes -DTB_WIN_ROWS=$rows -DTB_MAX_LINE=$line" \
    "$unit/lint_waivers.vlt" "${sources[@]}" "$(pwd)/$unit/fbd_host_tb.cpp" \
    >"$directory/build.log" 2>&1; then
    echo "host $name: build failed, see $directory/build.log"
    tail -20 "$directory/build.log"
    failed=$((failed + 1))
    status=1
    continue
  fi

  "$directory/Vfbd_host" +verilator+rand+reset+2 +verilator+seed+$((lanes + rows)) \
    >"$directory/run.log" 2>&1
  code=$?
  grep -v '^- pass' "$directory/run.log" | tail -30
  summary=$(grep -E '^host LANES=[0-9]+ WIN_ROWS=[0-9]+ MAX_LINE=[0-9]+: [0-9]+ passed, [0-9]+ failed$' \
    "$directory/run.log")
  if [ -z "$summary" ]; then
    echo "host $name: no summary line (exit $code)"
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

echo "host: $passed passed, $failed failed"
exit $status
