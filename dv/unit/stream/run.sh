#!/usr/bin/env bash
set -u

build_root=${BUILD_ROOT:-build/streamhost}
output=$build_root/unit_stream
unit=dv/unit/stream

in_sources=(
  rtl/fbd_pkg.sv
  rtl/common/fbd_clock_gate.sv
  rtl/common/fbd_ram_1r1w.sv
  rtl/stream/fbd_unpacker.sv
  rtl/stream/fbd_stream_in.sv
  dv/sva/fbd_axis_checker.sv
  dv/sva/fbd_stream_in_checker.sv
  dv/sva/fbd_stream_in_fifo_checker.sv
)
out_sources=(
  rtl/fbd_pkg.sv
  rtl/stream/fbd_stream_out.sv
  dv/sva/fbd_axis_checker.sv
  dv/sva/fbd_stream_out_checker.sv
)

passed=0
failed=0
status=0

run_one() {
  local module=$1 lanes=$2
  shift 2
  local name=${module#fbd_}_lanes$lanes
  local directory=$output/$name
  mkdir -p "$directory"

  if ! ${VERILATOR:-verilator} --cc --exe --build -j 4 --assert -Wall \
    --x-assign unique --x-initial unique \
    -GLANES="$lanes" --top-module "$module" --Mdir "$directory" -o "V$module" \
    -CFLAGS "-O1 -DTB_LANES=$lanes" \
    "$unit/lint_waivers.vlt" "$@" "$(pwd)/$unit/${module}_tb.cpp" \
    >"$directory/build.log" 2>&1; then
    echo "stream $name: build failed, see $directory/build.log"
    tail -20 "$directory/build.log"
    failed=$((failed + 1))
    status=1
    return
  fi

  "$directory/V$module" +verilator+rand+reset+2 +verilator+seed+$((lanes + ${#module})) \
    >"$directory/run.log" 2>&1
  local code=$?
  grep -v '^- pass' "$directory/run.log" | tail -30
  local summary
  summary=$(grep -E "^${module#fbd_} LANES=[0-9]+: [0-9]+ passed, [0-9]+ failed$" "$directory/run.log")
  if [ -z "$summary" ]; then
    echo "stream $name: no summary line (exit $code)"
    failed=$((failed + 1))
    status=1
    return
  fi
  local run_passed run_failed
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
}

for lanes in 16 32; do
  run_one fbd_stream_in "$lanes" "${in_sources[@]}"
  run_one fbd_stream_out "$lanes" "${out_sources[@]}"
done

echo "stream: $passed passed, $failed failed"
exit $status
