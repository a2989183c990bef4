#!/usr/bin/env bash
# usage: dv/mutants/draw.sh [CONTROL_ROWS DATAPATH_ROWS [UNIT...]]
set -euo pipefail

cd "$(dirname "$0")/../.."
seed=dv/mutants/seed
table=dv/mutants/table.csv
work=build/mutants/draw

# rows already drawn stay, so a second draw must say how many rows to add
if [ -e "$table" ] && [ $# -lt 2 ]; then
  echo "draw: $table exists; give the number of control and datapath rows to add" >&2
  exit 1
fi
control_rows=${1:-15}
datapath_rows=${2:-15}
shift $(($# < 2 ? $# : 2))

# lines are drawn from the last commit, never from edits in progress
mkdir -p "$work"
python3 dv/mutants/mutate.py tree --revision HEAD --tree "$work/tree"
python3 dv/mutants/mutate.py pool --tree "$work/tree" --units "$@" >"$work/pool.tsv"

# rows follow lines that moved, and leave when their line is gone
if [ -e "$table" ]; then
  python3 dv/mutants/mutate.py relocate --tree "$work/tree" --table "$table"
fi

# one shuffle per class, and one operator start per row id
grep -P '^control\t' "$work/pool.tsv" | shuf --random-source="$seed" >"$work/control.tsv"
grep -P '^datapath\t' "$work/pool.tsv" | shuf --random-source="$seed" >"$work/datapath.tsv"
shuf -r -n 1000 -i 0-999 --random-source="$seed" >"$work/starts.txt"

python3 dv/mutants/mutate.py draw \
  --control "$work/control.tsv" \
  --datapath "$work/datapath.tsv" \
  --control-count "$control_rows" \
  --datapath-count "$datapath_rows" \
  --starts "$work/starts.txt" \
  --table "$table" \
  --tree "$work/tree"
