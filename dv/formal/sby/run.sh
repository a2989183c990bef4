#!/bin/bash
# usage: run.sh [WORK_DIR] [FILE:TASK ...]
set -u

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
work=${1:-build/formal}
shift $(($# > 0 ? 1 : 0))
case "$work" in
  /*) ;;
  *) work="$root/$work" ;;
esac
limit=${FORMAL_TIMEOUT:-600}
jobs=${FORMAL_JOBS:-4}

cd "$here" || exit 2
mkdir -p "$work"

# every task of every sby file unless named
proofs=("$@")
if [ ${#proofs[@]} -eq 0 ]; then
  for file in *.sby; do
    for task in $(sby --dumptasks "$file"); do
      proofs+=("${file%.sby}:$task")
    done
  done
fi

prove() {
  local file=${1%%:*}
  local task=${1##*:}
  local name="${file}_${task}"
  local config mode depth engine status seconds start
  config=$(sby --dumpcfg "$file.sby" "$task")
  mode=$(awk '$1 == "mode" {print $2}' <<< "$config")
  depth=$(awk '$1 == "depth" {print $2}' <<< "$config")
  engine=$(awk '/^\[engines\]/ {found = 1; next} found && NF {print; exit}' <<< "$config")
  if [ "$mode" = "bmc" ]; then
    depth="bounded, depth ${depth:-20}"
  elif [ "${engine%% *}" = "smtbmc" ]; then
    depth="unbounded, induction depth ${depth:-20}"
  else
    depth="unbounded"
  fi
  rm -rf "${work:?}/$name"
  start=$(date +%s)
  timeout "$limit" sby -f "$file.sby" -d "$work/$name" "$task" > "$work/$name.log" 2>&1
  status=$?
  seconds=$(($(date +%s) - start))
  # only an explicit pass counts; an error, a time-out or an unknown result fails
  if [ $status -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$work/$name.log"; then
    echo "$name: PASS ($engine, $depth) in ${seconds} s"
  else
    echo "$name: FAIL ($engine, $depth) after ${seconds} s, exit $status, see $work/$name.log"
    grep -E "failed assertion|ERROR|TIMEOUT|UNKNOWN" "$work/$name.log" | head -n 3
  fi
}

export -f prove
export work limit
results=$(mktemp "$work/results.XXXXXX")
printf '%s\n' "${proofs[@]}" | xargs -P "$jobs" -I{} bash -c 'prove "$1"' _ {} | tee "$results"

passed=$(grep -c ": PASS (" "$results")
rm -f "$results"
failed=$((${#proofs[@]} - passed))
echo "formal: $passed passed, $failed failed"
test "$failed" -eq 0
