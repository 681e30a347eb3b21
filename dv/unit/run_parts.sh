#!/usr/bin/env bash
# Unit testbench run in parts side by side

set -u

if [[ $# -lt 2 || $# -gt 3 ]]; then
  echo "usage: dv/unit/run_parts.sh <binary> <parts> [coverage file]" >&2
  exit 2
fi
binary=$1
parts=$2
data=${3:-}
logs=$(dirname "$binary")/parts
mkdir -p "$logs"

# Start every part, each with its own log and coverage file
pids=()
for ((part = 0; part < parts; part++)); do
  coverage=()
  [[ -n $data ]] && coverage=("+verilator+coverage+file+$data.part$part")
  "$binary" +verilator+seed+1 +verilator+rand+reset+2 +part=$part +parts=$parts "${coverage[@]}" \
    > "$logs/part$part.log" 2>&1 &
  pids+=($!)
done

# Collect the parts in order, and fail unless each one passed
status=0
for ((part = 0; part < parts; part++)); do
  wait "${pids[part]}" || status=1
  cat "$logs/part$part.log"
  if ! grep -q "TEST PASSED" "$logs/part$part.log"; then
    echo "part $part of $parts did not pass"
    status=1
  fi
done

# Merge the coverage of the parts into the one file the suite expects
if [[ -n $data ]]; then
  files=()
  for ((part = 0; part < parts; part++)); do
    [[ -s $data.part$part ]] && files+=("$data.part$part")
  done
  if [[ ${#files[@]} -gt 0 ]]; then
    verilator_coverage --write "$data" "${files[@]}" > "$logs/merge.log" 2>&1 || status=1
    rm -f "${files[@]}"
  fi
fi

[[ $status -eq 0 ]] && echo "$parts parts passed"
exit $status
