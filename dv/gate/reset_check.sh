#!/usr/bin/env bash
# Reset from X on a netlist in Icarus: reset_check.sh DIR NETLIST MODEL...
set -euo pipefail
dir=$1
shift
mkdir -p "$dir"
iverilog -g2005 -Irtl -o "$dir/reset.vvp" dv/gate/abt_gate_reset_tb.v "$@" > "$dir/build.log" 2>&1 ||
  { tail -n 20 "$dir/build.log"; exit 1; }
vvp -n "$dir/reset.vvp" > "$dir/reset.log" 2>&1 || { tail -n 20 "$dir/reset.log"; exit 1; }
cat "$dir/reset.log"

# Any X or active control output fails, and so does a run without its verdict
if grep -q '^\(X\|ACTIVE\|FAIL\) ' "$dir/reset.log" || ! grep -q '^PASS reset from X' "$dir/reset.log"; then
  echo "gate-reset: FAIL"
  exit 1
fi
echo "gate-reset: PASS"
