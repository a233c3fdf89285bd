#!/usr/bin/env bash
# stream gate, meter and per-stream counter unit tests; the argument is the build folder
set -uo pipefail
cd "$(dirname "$0")/../../.."
build=${1:-build/unit/psfp}
mkdir -p "$build"

flags=(--binary --timing --timescale 1ns/1ps --assert -j 2 -O2 --x-assign unique --x-initial unique
  -Wno-fatal -Wno-lint -Wno-style +incdir+rtl -o tb)
tests=(${PSFP_TESTS:-meter:1 meter:2 meter:3 gate:1 gate:2 gate:3})
status=0

obj="$build/psfp"
if ! verilator "${flags[@]}" --top-module tb_psfp --Mdir "$obj" \
  rtl/ct_pkg.sv rtl/ct_ram_sp.sv rtl/ct_lkp_bank_table.sv rtl/ct_meter.sv rtl/ct_stream_gates.sv \
  rtl/ct_psfp.sv dv/unit/psfp/tb_psfp.sv +incdir+dv/unit/psfp >"$obj.build.log" 2>&1; then
  tail -n 20 "$obj.build.log"
  echo "BUILD FAILED"
  exit 2
fi

for entry in "${tests[@]}"; do
  test=${entry%%:*}
  seed=${entry##*:}
  log="$obj/$test.$seed.log"
  if "$obj/tb" +test="$test" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    >"$log" 2>&1 && grep -q "^PASS" "$log" && ! grep -q -E "ERROR|Assertion failed|%Error" "$log"; then
    grep "^PASS" "$log"
  else
    echo "FAIL psfp $test seed $seed (log: $log)"
    { grep -m 10 -E "ERROR|FAIL|Assertion|%Error" "$log" || tail -n 5 "$log"; } | sed 's/^/  /'
    status=1
  fi
done
exit $status
