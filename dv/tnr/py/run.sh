#!/usr/bin/env bash
set -u

build_root=${BUILD_ROOT:-build}/tnr_model
py=dv/tnr/py
mkdir -p "$build_root"

if ! g++ -O2 -std=c++17 -Wall -Wextra -Idv/tnr/model dv/tnr/model/fbd_tnr_model.cpp dv/tnr/model/tnr_model_run.cpp \
  -o "$build_root/tnr_model_run" >"$build_root/run_build.log" 2>&1; then
  cat "$build_root/run_build.log"
  echo "tnr py: build of the sequence driver failed"
  exit 1
fi

# kind, pan step, seed
runs=(
  "static 0,0 1"
  "pan 3,1 1"
  "pan -3,-1 2"
  "object 0,0 3"
)

passed=0
failed=0
for run in "${runs[@]}"; do
  read -r kind step seed <<<"$run"
  name=${kind}_${step/,/_}_$seed
  prefix=$build_root/$name
  true_vector=()
  if [ "$kind" = pan ]; then
    true_vector=(--true-vector="$step")
  fi
  echo "$name"
  if python3 "$py/tnr_sequences.py" --kind "$kind" --step="$step" --seed "$seed" --width 256 --height 64 --frames 8 \
    --output "$prefix.seq" --clean "$prefix.clean.seq" --registers "$prefix.registers.json" &&
    "$build_root/tnr_model_run" --sequence "$prefix.seq" --registers "$prefix.registers.json" \
      --output "$prefix.out.seq" --vectors "$prefix.vec" >"$prefix.run.log" &&
    python3 "$py/tnr_check.py" --input "$prefix.seq" --output "$prefix.out.seq" --vectors "$prefix.vec" \
      --registers "$prefix.registers.json" --clean "$prefix.clean.seq" "${true_vector[@]}"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

echo "tnr py: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
