#!/bin/sh
# run_top.sh CONFIG [TEST SEED], with CONFIG such as l32r5m4096
set -eu

config=$1
root=$(cd "$(dirname "$0")/../../.." && pwd)
build_root=${BUILD_ROOT:-$root/build/tests}
lanes=$(echo "$config" | sed -n 's/^l\([0-9]*\)r[0-9]*m[0-9]*$/\1/p')
rows=$(echo "$config" | sed -n 's/^l[0-9]*r\([0-9]*\)m[0-9]*$/\1/p')
line=$(echo "$config" | sed -n 's/^l[0-9]*r[0-9]*m\([0-9]*\)$/\1/p')
if [ -z "$lanes" ] || [ -z "$rows" ] || [ -z "$line" ]; then
  echo "FAIL bad configuration name '$config'"
  exit 2
fi

dir=$build_root/top_$config
mkdir -p "$dir"

# one build per configuration even when several tests start together
(
  flock 9
  make -s -f "$root/dv/tests/top/top.mk" ROOT="$root" DIR="$dir" LANES="$lanes" ROWS="$rows" LINE="$line"
) 9>"$dir/.lock"

if [ $# -ge 3 ]; then
  export FBD_ROOT="$root"
  export FBD_WORK="$dir/work"
  mkdir -p "$FBD_WORK"
  exec "$dir/fbd_top_tests" --test "$2" --seed "$3"
fi
