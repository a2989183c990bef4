#!/bin/bash
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build_root=${BUILD_ROOT:-build/dmem}
case "$build_root" in
  /*) work="$build_root/formal_dmem" ;;
  *) work="$root/$build_root/formal_dmem" ;;
esac
limit=${FORMAL_TIMEOUT:-900}
tasks=${*:-ownership_l32 bound_l32 ownership_l16 bound_l16}

mkdir -p "$work"
cd "$here" || exit 2
passed=0
failed=0
for task in $tasks; do
  rm -rf "$work/$task"
  start=$(date +%s)
  timeout "$limit" sby -f dmem.sby -d "$work/$task" "$task" > "$work/$task.log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))
  # only an explicit pass counts; an error, a time-out or an unknown result fails
  if [ $status -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$work/$task.log"; then
    echo "$task: proved (abc pdr, unbounded) in ${seconds} s"
    passed=$((passed + 1))
  else
    echo "$task: FAILED after ${seconds} s (exit $status), see $work/$task.log"
    grep -E "failed assertion|ERROR|TIMEOUT|UNKNOWN" "$work/$task.log" | head -n 5
    failed=$((failed + 1))
  fi
done
echo "formal_dmem: $passed passed, $failed failed"
test $failed -eq 0
