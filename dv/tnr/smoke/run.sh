#!/usr/bin/env bash
set -u

build_root=${BUILD_ROOT:-build}
directory=$build_root/tnr_smoke
seed=${1:-1}
mkdir -p "$directory"

sources=()
for list in rtl/fbd_tnr_top.f dv/sva/tnr_checkers.f; do
  if [ ! -f "$list" ]; then
    echo "tnr_smoke: missing file list $list"
    exit 1
  fi
  while read -r source; do
    [ -n "$source" ] && sources+=("$source")
  done <"$list"
done

if ! ${VERILATOR:-verilator} --cc --exe --build -j 2 --assert \
  --x-assign unique --x-initial unique \
  --top-module fbd_tnr_top --Mdir "$directory" -o Vfbd_tnr_top \
  -CFLAGS "-O1 -std=c++17" \
  rtl/tnr/lint_waivers.vlt "${sources[@]}" "$(pwd)/dv/tnr/smoke/fbd_tnr_smoke.cpp" \
  >"$directory/build.log" 2>&1; then
  echo "tnr_smoke: build failed, see $directory/build.log"
  tail -20 "$directory/build.log"
  echo "tnr_smoke: 0 passed, 1 failed"
  exit 1
fi

timeout 600 "$directory/Vfbd_tnr_top" +verilator+rand+reset+2 +verilator+seed+"$seed" >"$directory/run.log" 2>&1
code=$?
tail -40 "$directory/run.log"
summary=$(grep -E '^tnr_smoke: [0-9]+ passed, [0-9]+ failed$' "$directory/run.log")
if [ -z "$summary" ]; then
  echo "tnr_smoke: no summary line (exit $code)"
  exit 1
fi
failed=$(echo "$summary" | sed -E 's/.*, ([0-9]+) failed/\1/')
if [ "$code" -ne 0 ] || [ "$failed" -ne 0 ]; then
  exit 1
fi
exit 0
