#!/usr/bin/env bash
# builds and runs the recovery and decision testbench; the argument is the build folder
set -uo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$(mkdir -p "${1:-build/unit/frer}" && cd "${1:-build/unit/frer}" && pwd)
here="$root/dv/unit/frer"
source "$root/dv/coverage/flags.sh"
tests=(random:1 random:2 random:3 back_to_back:1 reset_over_forward:1 latent_test_reset:1
  commit_in_flight:1 late_copy:1 rollover:1 latent:1 timer:1 skip_ahead:1)

if ! verilator "${coverage_flags[@]}" --binary --timing --timescale 1ns/1ps --assert -j 2 -Wno-fatal -Wno-lint -Wno-style --x-assign unique \
  --x-initial unique +incdir+"$root/rtl" +incdir+"$here" -CFLAGS -O1 --top-module tb_frer \
  -Mdir "$build/obj" "$root/rtl/ct_pkg.sv" "$root/rtl/ct_ram_sp.sv" "$root/rtl/ct_lkp_bank_table.sv" \
  "$root/rtl/ct_rcvy_step.sv" "$root/rtl/ct_rcvy.sv" "$root/rtl/ct_rr_arb.sv" "$root/rtl/ct_decide.sv" \
  "$here/tb_frer.sv" \
  >"$build/build.log" 2>&1; then
  tail -n 40 "$build/build.log"
  echo "BUILD FAILED"
  exit 2
fi

status=0
for entry in "${tests[@]}"; do
  test=${entry%%:*}
  seed=${entry##*:}
  log="$build/$test.$seed.log"
  "$build/obj/Vtb_frer" +test="$test" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" $(coverage_file "$build" "$test.$seed") >"$log" 2>&1
  if grep -q "^PASS" "$log" && ! grep -qE "%Error|Assertion failed|^ERROR" "$log"; then
    grep "^PASS" "$log"
  else
    echo "FAIL frer $test seed $seed (log: $log)"
    grep -m 10 -E "%Error|ERROR|FAIL|Assertion" "$log" | sed 's/^/  /'
    status=1
  fi
done
exit $status
