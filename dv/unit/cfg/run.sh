#!/usr/bin/env bash
# builds and runs the cfg unit testbenches; the argument is the build folder
set -euo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${1:-${TMPDIR:-/tmp}/ct_unit_cfg}
mkdir -p "$build"
build=$(cd "$build" && pwd)
here="$root/dv/unit/cfg"
seeds=${SEEDS:-"1 2 3"}
source "$root/dv/coverage/flags.sh"

vflags=("${coverage_flags[@]}" --binary --timing --assert --timescale 1ns/1ps -j 4 -Wno-fatal -Wno-lint -Wno-style
  +incdir+"$root/rtl" +incdir+"$here" -CFLAGS -O0)

build_tb() {
  local top=$1
  shift
  verilator "${vflags[@]}" --top-module "$top" -Mdir "$build/$top" "$@" >"$build/$top.build.log" 2>&1 ||
    { tail -n 40 "$build/$top.build.log"; return 1; }
}

cfg_rtl=("$root/rtl/ct_pkg.sv" "$root/rtl/ct_commit.sv" "$root/rtl/ct_cfg_table.sv" "$root/rtl/ct_cfg_port_regs.sv" "$root/rtl/ct_cfg_port.sv"
  "$root/rtl/ct_cfg.sv")
build_tb tb_ct_cfg "${cfg_rtl[@]}" "$here/tb_ct_cfg.sv" &
build_tb tb_ct_stats "$root/rtl/ct_pkg.sv" "$root/rtl/ct_ram_sp.sv" "$root/rtl/ct_stats_stream.sv" "$root/rtl/ct_stats.sv" "$here/tb_ct_stats.sv" &
build_tb tb_ct_regs_h "${cfg_rtl[@]}" "$here/tb_ct_regs_h.sv" "$here/ct_regs_dpi.c" -CFLAGS "-I$root/sw" &
built=1
for job in $(jobs -p); do
  wait "$job" || built=0
done
if [ "$built" -eq 0 ]; then
  echo "BUILD FAILED"
  exit 2
fi

status=0
for top in tb_ct_cfg tb_ct_stats tb_ct_regs_h; do
  for seed in $seeds; do
    log="$build/$top.$seed.log"
    "$build/$top/V$top" +seed="$seed" +verilator+error+limit+50 $(coverage_file "$build" "$top.$seed") >"$log" 2>&1 || true
    if grep -q "^PASS" "$log" && ! grep -qE "%Error|Assertion failed" "$log"; then
      echo "PASS cfg $top seed $seed"
    else
      echo "FAIL cfg $top seed $seed (log: $log)"
      grep -E "%Error|Error|FAIL" "$log" | head -n 20
      status=1
    fi
  done
done
exit $status
