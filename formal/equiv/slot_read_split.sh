#!/usr/bin/env bash
# Equivalence of the split read side

# The check reads two commits from git and takes about five minutes, so it is not
# part of CI.
set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
exec "$root/formal/equiv/prove_split.sh" lmc_slot_read read_gold.ys read_gate.ys "-v" \
  "${1:-2d9d56b}" "${2:-HEAD}" "${3:-$root/build/equiv_slot_read}"
