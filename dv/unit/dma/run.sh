#!/usr/bin/env bash
set -u

build_root=${BUILD_ROOT:-build/dma}
directory=$build_root/unit_dma
unit=dv/unit/dma
sources=(
  rtl/fbd_pkg.sv
  rtl/dma/fbd_dma_pkg.sv
  rtl/common/fbd_fifo.sv
  rtl/common/fbd_ram_1r1w.sv
  rtl/dma/fbd_dma_buffer.sv
  rtl/dma/fbd_dma_reader.sv
  rtl/dma/fbd_dma_writer.sv
  rtl/dma/fbd_dma_target.sv
  rtl/dma/fbd_dma.sv
  dv/sva/fbd_fifo_checker.sv
  dv/sva/fbd_axi_master_checker.sv
  dv/sva/fbd_dma_checker.sv
  dv/sva/fbd_dma_buffer_checker.sv
  dv/sva/fbd_dma_reader_checker.sv
  dv/sva/fbd_dma_writer_checker.sv
)
mkdir -p "$directory"

if ! ${VERILATOR:-verilator} --cc --exe --build -j 2 --assert -Wall \
  --x-assign unique --x-initial unique \
  --top-module fbd_dma --Mdir "$directory" -o Vfbd_dma \
  -CFLAGS "-O1 -std=c++17" \
  "$unit/lint_waivers.vlt" "${sources[@]}" "$(pwd)/$unit/fbd_dma_tb.cpp" \
  >"$directory/build.log" 2>&1; then
  echo "dma: build failed, see $directory/build.log"
  tail -20 "$directory/build.log"
  echo "dma: 0 passed, 1 failed"
  exit 1
fi

"$directory/Vfbd_dma" +verilator+rand+reset+2 +verilator+seed+7 >"$directory/run.log" 2>&1
code=$?
grep -v '^- pass' "$directory/run.log" | tail -60
summary=$(grep -E '^dma: [0-9]+ passed, [0-9]+ failed$' "$directory/run.log")
if [ -z "$summary" ]; then
  echo "dma: no summary line (exit $code)"
  exit 1
fi
failed=$(echo "$summary" | sed -E 's/.*, ([0-9]+) failed/\1/')
if [ "$code" -ne 0 ] || [ "$failed" -ne 0 ]; then
  exit 1
fi
exit 0
