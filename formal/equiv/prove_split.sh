#!/usr/bin/env bash
# Equivalence of a module before and after a split

# Usage: prove_split.sh <name> <gold script> <gate script> <dprove options> <gold
# commit> <gate commit> <work folder>. Flops without reset start at zero on both
# sides.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
here=$root/formal/equiv
name=$1
gold_script=$2
gate_script=$3
dprove_options=$4
gold_rev=$5
gate_rev=$6
work=$7
export TMPDIR=${TMPDIR:-/tmp}

# Check the tools
for tool in git yosys yosys-abc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "equiv: failed, $tool not found"
    exit 1
  fi
done
trap 'echo "equiv: failed, a step stopped with an error, see $work"' ERR

# Export both sides
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
git -C "$root" archive "$gold_rev" rtl | tar -x -C "$work/gold"
git -C "$root" archive "$gate_rev" rtl | tar -x -C "$work/gate"
echo "equiv: $name, gold $(git -C "$root" rev-parse --short "$gold_rev"), gate $(git -C "$root" rev-parse --short "$gate_rev")"

# Read, flatten and join both sides
cd "$work"
echo "equiv: reading both sides"
yosys -q -l read_gold.log -s "$here/$gold_script" > /dev/null
yosys -q -l read_gate.log -s "$here/$gate_script" > /dev/null
echo "equiv: building the miter"
yosys -q -l miter.log -s "$here/miter.ys" > /dev/null 2>&1

# Prove the miter by induction
echo "equiv: running dprove"
status=0
timeout "${LMC_EQUIV_TIMEOUT:-3600}" yosys-abc -c "read_aiger miter.aig; print_stats; dprove $dprove_options" > dprove.log 2>&1 || status=$?
if grep -q "Networks are equivalent" dprove.log; then
  echo "equiv: passed, networks are equivalent (${SECONDS} s)"
  exit 0
fi
tail -n 5 dprove.log
if grep -qi "networks are not equivalent" dprove.log; then
  echo "equiv: failed, networks are not equivalent (${SECONDS} s), see $work/dprove.log"
elif [ "$status" -eq 124 ]; then
  echo "equiv: failed, dprove timed out (${SECONDS} s), see $work/dprove.log"
else
  echo "equiv: failed, dprove left the miter undecided (${SECONDS} s), see $work/dprove.log"
fi
exit 1
