#!/usr/bin/env bash
set -u

build_root=${BUILD_ROOT:-build/pixel}
output=$build_root/unit_pixel
unit=dv/unit/pixel
sources=(
  rtl/fbd_pkg.sv
  rtl/pixel/fbd_pixel_pkg.sv
  rtl/common/fbd_clock_gate.sv
  rtl/common/fbd_ram_sp.sv
  rtl/pixel/fbd_gamma_tables.sv
  rtl/pixel/fbd_gamma.sv
  rtl/pixel/fbd_chroma_down.sv
  rtl/pixel/fbd_chroma_up.sv
  rtl/pixel/fbd_pixel.sv
  dv/sva/fbd_pixel_checker.sv
  dv/sva/fbd_gamma_cover.sv
)

passed=0
failed=0
status=0
mkdir -p "$output"

# references from NumPy and SciPy
if ! python3 dv/py/gamma_accuracy.py; then
  failed=$((failed + 1))
  status=1
else
  passed=$((passed + 1))
fi
if ! python3 dv/py/gamma_tables.py --tables "$output/tables.txt" --expected "$output/expected.txt" ||
  ! python3 "$unit/chroma_reference.py" --out "$output/chroma.txt"; then
  echo "pixel: 0 passed, 1 failed"
  exit 1
fi

for lanes in 16 32; do
  directory=$output/lanes$lanes
  mkdir -p "$directory"

  if ! ${VERILATOR:-verilator} --cc --exe --build -j 4 --assert -Wall \
    --x-assign unique --x-initial unique \
    -GLANES=$lanes \
    --top-module fbd_pixel --Mdir "$directory" -o Vfbd_pixel \
    -CFLAGS "-O1 -std=c++17 -DTB_LANES=$lanes" \
    rtl/lint_waivers.vlt "$unit/lint_waivers.vlt" "${sources[@]}" "$(pwd)/$unit/fbd_pixel_tb.cpp" \
    >"$directory/build.log" 2>&1; then
    echo "pixel lanes $lanes: build failed, see $directory/build.log"
    tail -20 "$directory/build.log"
    failed=$((failed + 1))
    status=1
    continue
  fi

  "$directory/Vfbd_pixel" +verilator+rand+reset+2 +verilator+seed+$lanes \
    --tables="$output/tables.txt" --expected="$output/expected.txt" --chroma="$output/chroma.txt" \
    >"$directory/run.log" 2>&1
  code=$?
  grep -v '^- ' "$directory/run.log" | tail -40
  summary=$(grep -E '^pixel LANES=[0-9]+: [0-9]+ passed, [0-9]+ failed$' "$directory/run.log")
  if [ -z "$summary" ]; then
    echo "pixel lanes $lanes: no summary line (exit $code)"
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

echo "pixel: $passed passed, $failed failed"
exit $status
