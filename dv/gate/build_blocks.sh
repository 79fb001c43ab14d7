#!/usr/bin/env bash
# Verilate unit modules of a netlist as libraries: build_blocks.sh DIR JOBS NETLIST... -- MODEL...
set -euo pipefail
dir=$1
jobs=$2
shift 2
netlists=()
while [ "$1" != "--" ]; do
  netlists+=("$1")
  shift
done
shift
mkdir -p "$dir"

# The flow names each uniquified module after its instance path
# (\abt_slice$abt_top.g_slice[3].u_slice), which is no C++ name, so every
# such name becomes a plain identifier (abt_slice_abt_top_g_slice_3__u_slice).
perl -pe 's/\\(abt_\w+\$abt_top\.\S*)/($name = $1) =~ s#\W#_#g; $name/ge' "${netlists[@]}" > "$dir/netlist.v"

# One file for each module, so that a block reads only its own modules
# (-y). A whole netlist gives abt_top to the testbench, and the modules that
# it instantiates become blocks. Unit netlists are blocks as they stand.
mkdir -p "$dir/modules"
rm -f "$dir"/modules/*.v
awk -v dir="$dir/modules" '/^module / { name = $2; sub(/\(.*/, "", name); out = dir "/" name ".v" }
  out { print > out }
  /^endmodule/ { close(out); out = "" }' "$dir/netlist.v"
if [ -f "$dir/modules/abt_top.v" ]; then
  cp "$dir/modules/abt_top.v" "$dir/top.v"

  # The flow splits every internal bus of abt_top into bits (\ws_ctx[0]),
  # and the testbench reads a few of them whole (dut.ws_ctx), so each bus
  # whose bits are all left is put together again under its own name.
  perl -0pi -e '
    my (%bits, %declared);
    $declared{$1} = 1 while /^\s*(?:wire|input|output|inout)\s+(?:\[[^\]]*\]\s*)?(\w+)\s*;/mg;
    $bits{$1}{$2} = 1 while /^\s*wire \\(\w+)\[(\d+)\] ;/mg;
    my $buses = "";
    for my $name (sort keys %bits) {
      my $width = keys %{$bits{$name}};
      next if $declared{$name} || grep { !$bits{$name}{$_} } 0 .. $width - 1;
      $buses .= "  wire [" . ($width - 1) . ":0] $name = {" .
        join(", ", map { "\\" . $name . "[$_] " } reverse 0 .. $width - 1) . "};\n";
    }
    s/^endmodule/${buses}endmodule/m;
  ' "$dir/top.v"

  awk '$1 ~ /^abt_[a-z_]+_abt_top_/ { print $1 }' "$dir/top.v" | sort -u > "$dir/blocks.txt"
else
  : > "$dir/top.v"
  sed -n 's/^module \(abt_[a-z_]*\) *(.*/\1/p' "$dir/netlist.v" > "$dir/blocks.txt"
fi
test -s "$dir/blocks.txt" || { echo "build_blocks: no unit modules found"; exit 1; }
if grep -qx abt_slice "$dir/blocks.txt" && [ -z "${GATE_SLICE_ID:-}" ]; then
  echo "build_blocks: a slice netlist needs GATE_SLICE_ID"
  exit 1
fi

# One Verilator run and one library build per block, JOBS at a time, each
# logging its time and peak memory. The prefix is given because Verilator
# escapes the double underscores of uniquified module names in the default
# one, and the makefile name would no longer match. The libraries are
# compiled without optimization, which is much quicker and fast enough for
# one short test.
build() {
  local block=$1
  shift
  /usr/bin/time -v verilator --cc --lib-create "$block" --prefix "V$block" --top-module "$block" --Mdir "$dir/$block" \
    -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-TIMESCALEMOD \
    --x-assign unique --x-initial unique -y "$dir/modules" "$dir/modules/$block.v" "$@" > "$dir/$block.log" 2>&1 &&
    /usr/bin/time -v make -s -C "$dir/$block" -f "V$block.mk" OPT_FAST=-O0 OPT_SLOW=-O0 \
      "lib$block.a" >> "$dir/$block.log" 2>&1 ||
    { echo "build_blocks: $block failed, see $dir/$block.log"; return 1; }
}
export -f build
export dir
xargs -P "$jobs" -I {} bash -c 'build {} "$@"' _ "$@" < "$dir/blocks.txt"

# A slice netlist holds one SLICE_ID, so it takes the place of that slice
# alone (GATE_SLICE_ID) behind a small module that keeps the other slices RTL.
rm -f "$dir/abt_slice_rtl.v"
if grep -qx abt_slice "$dir/blocks.txt"; then
  wrapper=$dir/abt_slice/abt_slice.sv
  sed -i 's/^module abt_slice (/module abt_slice_gate (/; s/-module "abt_slice"/-module "abt_slice_gate"/' "$wrapper"
  sed 's/^module abt_slice #(/module abt_slice_rtl #(/' rtl/abt_slice.v > "$dir/abt_slice_rtl.v"
  {
    echo "module abt_slice #(parameter SLICE_ID = 0) ("
    sed -n '/^module abt_slice_gate (/,/^ *);/{//!p}' "$wrapper"
    echo ");"
    echo "  if (SLICE_ID == $GATE_SLICE_ID) begin : g_gate"
    echo "    abt_slice_gate u_slice (.*);"
    echo "  end else begin : g_rtl"
    echo "    abt_slice_rtl #(.SLICE_ID(SLICE_ID)) u_slice (.*);"
    echo "  end"
    echo "endmodule"
  } >> "$wrapper"
fi
