#!/usr/bin/env bash
# Equivalence of the split write beat ring

# The line RAM is kept on both sides as flops. The check reads two commits from git
# and takes about four minutes, so it is not part of CI.
#
# Raise the BMC conflict limit of dprove tenfold. A fault in the ring first shows in
# the fifth frame, beyond the reach of the default limit, and the register
# correspondence that follows ran for an hour without an answer.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
exec "$root/formal/equiv/prove_split.sh" lmc_slot_write ring_gold.ys ring_gate.ys "-E 20000 -v" \
  "${1:-5ef588e}" "${2:-HEAD}" "${3:-$root/build/equiv_slot_ring}"
