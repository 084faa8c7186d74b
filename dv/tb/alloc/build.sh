#!/bin/sh
# Build the allocation unit testbench
set -eu

cores=${1:-32}
root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl=${WK_RTL_DIR:-$root/rtl}
out=${WK_BUILD_DIR:-$root/build}/tb_alloc_$cores
jobs=${WK_JOBS:-4}

# Verilate the unit alone, with assertions and a random start state
echo "tb_alloc: building NUM_CORES $cores in $out"
mkdir -p "$out"
verilator --cc --exe --build -j "$jobs" \
  --top-module wk_alloc -GNUM_CORES="$cores" \
  --assert --x-assign unique --x-initial unique -Wno-fatal \
  -y "$rtl" -y "$rtl/models" +libext+.sv \
  -CFLAGS "-std=c++17 -O1 -DWK_NUM_CORES=$cores -I$root/dv/model -I$root/dv/tb/common" \
  -Mdir "$out" -o tb_alloc \
  "$rtl/wk_pkg.sv" "$rtl/wk_alloc.sv" \
  "$root/dv/tb/alloc/tb_alloc.cpp" "$root/dv/model/alloc_ref.cpp" >"$out/build.log" 2>&1 || {
  cat "$out/build.log"
  echo "tb_alloc: build failed"
  exit 1
}
echo "tb_alloc: built $out/tb_alloc"
