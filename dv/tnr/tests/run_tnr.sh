#!/bin/sh
# run_tnr.sh CONFIG [TEST SEED [OPTIONS]], with CONFIG such as m4096r4
set -eu

config=$1
root=$(cd "$(dirname "$0")/../../.." && pwd)
build_root=${BUILD_ROOT:-$root/build/tests}
max_line=$(echo "$config" | sed -n 's/^m\([0-9]*\)r[0-9]*$/\1/p')
range_y=$(echo "$config" | sed -n 's/^m[0-9]*r\([0-9]*\)$/\1/p')
if [ -z "$max_line" ] || [ -z "$range_y" ]; then
  echo "FAIL bad configuration name '$config'"
  exit 2
fi

dir=$build_root/tnr_$config
mkdir -p "$dir"

# one build per configuration even when several tests start together
(
  flock 9
  make -s -f "$root/dv/tnr/tests/tnr.mk" ROOT="$root" DIR="$dir" MAX_LINE="$max_line" RANGE_Y="$range_y"
) 9>"$dir/.lock"

if [ $# -ge 3 ]; then
  test=$2
  seed=$3
  shift 3
  exec "$dir/fbd_tnr_tests" --test "$test" --seed "$seed" "$@"
fi
