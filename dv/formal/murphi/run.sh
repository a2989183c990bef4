#!/bin/sh

set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${1:-build/murphi}
limit=${MODEL_TIME_LIMIT:-300}
threads=${MODEL_THREADS:-2}

mkdir -p "$build" || exit 1
command -v rumur > /dev/null || { echo "model: rumur not found (Debian package rumur)" >&2; exit 1; }

status=0
for model in dmem_protocol dmem_pipeline; do
  # the pipeline model always has a clock rule enabled, so its deadlocks show as bound violations instead
  case $model in
    dmem_pipeline) deadlock=off ;;
    *) deadlock=stuttering ;;
  esac

  if ! rumur --threads "$threads" --deadlock-detection "$deadlock" --output "$build/$model.c" "$here/$model.m" \
    || ! cc -O2 -mcx16 -o "$build/$model" "$build/$model.c" -lpthread; then
    echo "model: $model did not build" >&2
    status=1
    continue
  fi

  start=$(date +%s)
  timeout "$limit" "$build/$model" > "$build/$model.log" 2>&1
  code=$?
  seconds=$(( $(date +%s) - start ))
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .* rules fired.*/\1/p' "$build/$model.log" | tail -n 1)

  if [ $code -eq 124 ]; then
    echo "model: $model did not finish within $limit s" >&2
    status=1
  elif [ $code -ne 0 ] || ! grep -q "No error found" "$build/$model.log"; then
    echo "model: $model failed after $seconds s, see $build/$model.log" >&2
    status=1
  elif [ -z "$states" ]; then
    echo "model: $model gave no state count, see $build/$model.log" >&2
    status=1
  else
    echo "model: $model passed, $states states in $seconds s"
  fi
done
exit $status
