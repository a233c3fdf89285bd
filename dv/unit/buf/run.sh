#!/usr/bin/env bash
# usage: run.sh BUILD_DIR [SEED...]
set -euo pipefail
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${1:-build/unit/buf}
shift || true
seeds=${*:-"1 2 3"}
mkdir -p "$build"
build=$(cd "$build" && pwd)

cd "$root"
source dv/coverage/flags.sh
verilator "${coverage_flags[@]}" --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
  -O2 -j 0 --x-assign unique --x-initial unique --Mdir "$build/obj" -o ct_buf_tb \
  +incdir+rtl --top-module ct_buf_tb \
  rtl/ct_pkg.sv rtl/ct_ram_sp.sv rtl/ct_fifo.sv rtl/ct_rr_arb.sv \
  rtl/ct_buf_free_list.sv rtl/ct_buffer.sv \
  rtl/ct_qm_next_frame.sv rtl/ct_qm_release.sv rtl/ct_queue_mgr.sv \
  "$here/ct_qm_release_bound.sv" "$here/ct_buf_tb.sv" > "$build/compile.log" 2>&1 || {
  tail -n 40 "$build/compile.log"
  echo "BUILD FAILED"
  exit 2
}

status=0
for seed in $seeds; do
  log="$build/seed$seed.log"
  if "$build/obj/ct_buf_tb" +verilator+seed+"$seed" +verilator+rand+reset+2 $(coverage_file "$build" "buf.$seed") > "$log" 2>&1 && grep -q "^PASS buf" "$log"; then
    echo "PASS buf seed $seed"
  else
    echo "FAIL buf seed $seed (log: $log)"
    tail -n 20 "$log"
    status=1
  fi
done
exit $status
