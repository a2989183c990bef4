#!/usr/bin/env bash
set -u

build_root=${BUILD_ROOT:-build}/tnr_model
model=dv/tnr/model
mkdir -p "$build_root"

if ! g++ -O2 -std=c++17 -Wall -Wextra -I"$model" \
  "$model/fbd_tnr_model.cpp" "$model/test/tnr_model_test.cpp" \
  -o "$build_root/tnr_model_test" >"$build_root/test_build.log" 2>&1; then
  cat "$build_root/test_build.log"
  echo "tnr model: build of the self-test failed"
  exit 1
fi

if ! g++ -O2 -std=c++17 -Wall -Wextra -I"$model" \
  "$model/fbd_tnr_model.cpp" "$model/tnr_model_run.cpp" \
  -o "$build_root/tnr_model_run" >"$build_root/run_build.log" 2>&1; then
  cat "$build_root/run_build.log"
  echo "tnr model: build of the sequence driver failed"
  exit 1
fi

"$build_root/tnr_model_test"
