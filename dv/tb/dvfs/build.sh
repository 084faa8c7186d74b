#!/bin/sh
# Build the DVFS unit testbench
set -eu

cores=${1:-32}
root=$(cd "$(dirname "$0")/../../.." && pwd)
rtl=${WK_RTL_DIR:-$root/rtl}
if [ "$cores" = 32 ]; then name=tb_dvfs; else name=tb_dvfs_$cores; fi
out=${WK_BUILD_DIR:-$root/build}/$name
jobs=${WK_JOBS:-4}

# Verilate the unit alone, with assertions and a random start state
echo "tb_dvfs: building NUM_CORES $cores in $out"
mkdir -p "$out"
verilator --cc --exe --build -j "$jobs" \
  --top-module wk_dvfs -GNUM_CORES="$cores" \
  --assert --x-assign unique --x-initial unique -Wno-fatal \
  -y "$rtl" -y "$rtl/models" +libext+.sv \
  -CFLAGS "-std=c++17 -O1 -DWK_NUM_CORES=$cores -I$root/dv/tb/common" \
  -Mdir "$out" -o tb_dvfs \
  "$rtl/wk_pkg.sv" "$rtl/wk_dvfs.sv" \
  "$root/dv/tb/dvfs/tb_dvfs.cpp" >"$out/build.log" 2>&1 || {
  cat "$out/build.log"
  echo "tb_dvfs: build failed"
  exit 1
}
echo "tb_dvfs: built $out/tb_dvfs"
