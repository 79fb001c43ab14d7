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
  awk '$1 ~ /^abt_[a-z_]+_abt_top_/ { print $1 }' "$dir/top.v" | sort -u > "$dir/blocks.txt"
else
  : > "$dir/top.v"
  sed -n 's/^module \(abt_[a-z_]*\) *(.*/\1/p' "$dir/netlist.v" > "$dir/blocks.txt"
fi
test -s "$dir/blocks.txt" || { echo "build_blocks: no unit modules found"; exit 1; }

# One Verilator run and one library build per block, JOBS at a time, each
# logging its time and peak memory. The libraries are compiled without
# optimization, which is much quicker and fast enough for one short test.
build() {
  local block=$1
  shift
  /usr/bin/time -v verilator --cc --lib-create "$block" --top-module "$block" --Mdir "$dir/$block" \
    -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-TIMESCALEMOD \
    --x-assign unique --x-initial unique -y "$dir/modules" "$dir/modules/$block.v" "$@" > "$dir/$block.log" 2>&1 &&
    /usr/bin/time -v make -s -C "$dir/$block" -f "V$block.mk" OPT_FAST=-O0 OPT_SLOW=-O0 \
      "lib$block.a" >> "$dir/$block.log" 2>&1 ||
    { echo "build_blocks: $block failed, see $dir/$block.log"; return 1; }
}
export -f build
export dir
xargs -P "$jobs" -I {} bash -c 'build {} "$@"' _ "$@" < "$dir/blocks.txt"
