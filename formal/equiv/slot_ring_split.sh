#!/usr/bin/env bash
# Equivalence of the split write beat ring

# Flops without reset start at zero on both sides, and the line RAM is kept on
# both sides as flops. The check reads two commits from git and takes about
# four minutes, so it is not part of CI.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
here=$root/formal/equiv
gold_rev=${1:-5ef588e}
gate_rev=${2:-HEAD}
work=${3:-$root/build/equiv_slot_ring}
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
echo "equiv: gold $(git -C "$root" rev-parse --short "$gold_rev"), gate $(git -C "$root" rev-parse --short "$gate_rev")"

# Read, flatten and join both sides
cd "$work"
echo "equiv: reading both sides"
yosys -q -l read_gold.log -s "$here/ring_gold.ys" > /dev/null
yosys -q -l read_gate.log -s "$here/ring_gate.ys" > /dev/null
echo "equiv: building the miter"
yosys -q -l miter.log -s "$here/miter.ys" > /dev/null 2>&1

# Prove the miter by induction
#
# Raise the BMC conflict limit of dprove tenfold. A fault in the ring first
# shows in the fifth frame, beyond the reach of the default limit, and the
# register correspondence that follows ran for an hour without an answer.
echo "equiv: running dprove"
status=0
timeout "${LMC_EQUIV_TIMEOUT:-3600}" yosys-abc -c "read_aiger miter.aig; print_stats; dprove -E 20000 -v" > dprove.log 2>&1 || status=$?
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
