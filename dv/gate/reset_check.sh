#!/usr/bin/env bash
# Reset from X in Icarus: reset_check.sh DIR NETLIST... MODEL...
set -euo pipefail
dir=$1
shift
mkdir -p "$dir"
iverilog -g2005 -Irtl -o "$dir/reset.vvp" dv/gate/abt_gate_reset_tb.v "$@" > "$dir/build.log" 2>&1 ||
  { tail -n 20 "$dir/build.log"; echo "gate-reset: FAIL, no build"; exit 1; }
vvp -n "$dir/reset.vvp" > "$dir/reset.log" 2>&1 ||
  { tail -n 20 "$dir/reset.log"; echo "gate-reset: FAIL, simulation error"; exit 1; }

# Outputs that a valid qualifies may stay X while the valid is low. Every
# other output of abt_top must be known in every checked cycle, and a
# valid, ready or interrupt output must be low while reset is held.
payload='^(m_core_rsp_(id|kind|hit|ppn|size|vsperm|gperm|gppn|fault|implicit|gpa)|m_l1_inv_(mask|stage|addr_en|asid_en|vmid_en|asid|vmid|vpn|pages)|m_axi_ar(id|addr)|s_axil_rdata|m_xlink_data|m_xlink_ack_tag)$'

# The port list comes from the abt_top module that was simulated
awk '/^[ \t]*module[ \t]+abt_top([ \t(#]|$)/ { top = 1 }
  top && /^[ \t]*output[ \t]/ { name = $NF; gsub(/[,;]/, "", name); print name }
  top && /^[ \t]*endmodule/ { top = 0 }' "$@" > "$dir/outputs.txt"

awk -v payload="$payload" -v outputs="$dir/outputs.txt" '
  BEGIN { while ((getline name < outputs) > 0) { port[name] = 1; ports++ } }
  /^OUT (reset|idle) [0-9]+ [a-z0-9_]+ [01xzXZ]+$/ {
    name = $4; value = $5; seen[name]++
    if (!(name in port)) { print "unknown output: " $0; bad++; next }
    if (name ~ payload) { if (value ~ /[xzXZ]/) unknown[name]++; next }
    if (value ~ /[xzXZ]/) { print "X: " $0; bad++ }
    else if ($2 == "reset" && name ~ /(valid|ready)$|^irq$/ && value ~ /1/) { print "active in reset: " $0; bad++ }
    next
  }
  /^DONE [0-9]+ [0-9]+$/ { cycles = $2 + $3; next }
  /: \$finish called at / { next }
  { print "unparsed: " $0; bad++ }
  END {
    if (ports == 0) { print "no abt_top outputs found"; bad++ }
    if (cycles == 0) { print "no DONE line"; bad++ }
    for (name in port) {
      if (seen[name] != cycles) { print "missing: " name " in " seen[name] + 0 " of " cycles " cycles"; bad++ }
      else if (name in unknown) print "note: payload " name " X in " unknown[name] " of " cycles " cycles"
    }
    if (bad) { print "gate-reset: FAIL, " bad " problems"; exit 1 }
    print "gate-reset: PASS, " ports " outputs in " cycles " cycles, control outputs known"
  }' "$dir/reset.log"
