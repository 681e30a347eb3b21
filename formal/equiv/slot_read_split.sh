#!/usr/bin/env bash
# Equivalence of the split read side

# Flops without reset start at zero on both sides. The check reads two commits
# from git and takes about five minutes, so it is not part of CI.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
here=$root/formal/equiv
gold_rev=${1:-2d9d56b}
gate_rev=${2:-HEAD}
work=${3:-$root/build/equiv_slot_read}
export TMPDIR=${TMPDIR:-/tmp}

# Export both sides
rm -rf "$work"
mkdir -p "$work/gold" "$work/gate"
git -C "$root" archive "$gold_rev" rtl | tar -x -C "$work/gold"
git -C "$root" archive "$gate_rev" rtl | tar -x -C "$work/gate"
echo "equiv: gold $(git -C "$root" rev-parse --short "$gold_rev"), gate $(git -C "$root" rev-parse --short "$gate_rev")"

# Read, flatten and join both sides
cd "$work"
echo "equiv: reading both sides"
yosys -q -l read_gold.log -s "$here/read_gold.ys" > /dev/null
yosys -q -l read_gate.log -s "$here/read_gate.ys" > /dev/null
echo "equiv: building the miter"
yosys -q -l miter.log -s "$here/miter.ys" > /dev/null 2>&1

# Prove the miter by induction
echo "equiv: running dprove"
timeout "${LMC_EQUIV_TIMEOUT:-3600}" yosys-abc -c "read_aiger miter.aig; print_stats; dprove -v" > dprove.log 2>&1 || true
if grep -q "Networks are equivalent" dprove.log; then
  echo "equiv: passed, networks are equivalent"
else
  tail -n 5 dprove.log
  echo "equiv: failed, see $work/dprove.log"
  exit 1
fi
