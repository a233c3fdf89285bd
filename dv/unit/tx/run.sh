#!/usr/bin/env bash
# egress port unit tests; "full" as second argument adds a build for port 0, and TX_BENCHES
# picks testbenches from scheduler, cbs, gcl, gcl_tables and port
set -uo pipefail
cd "$(dirname "$0")/../../.."
build=${1:-build/unit/tx}
mode=${2:-quick}
mkdir -p "$build"
source dv/coverage/flags.sh

flags=("${coverage_flags[@]}" --binary --timing --timescale 1ns/1ps --assert -j 2 -O2 --x-assign unique --x-initial unique
  -Wno-fatal -Wno-lint -Wno-style +incdir+rtl -o tb)
tests=(edits:1 random:1 random:2 priority:1 reset:1 latency:1 rate:1 gates:1 gates:2 openings:1 adjacent:1 never_fits:1 never_fits:2 window:1 window:2 long_run:1)
gcl_tests=(commit:1 commit:2 late:1 unwritten:1 cancel:1 cancel_join:1 cancel_join:2 hold:1 hold:2 step:1 step:2 step_commit:1 step_cancel:1 step_cancel:2 step_check:1 step_check:2 idle_step:1 runs:1 runs:2 runs_cancel:1 runs_step:1 hold_far:1 hold_far:2)
ports=(5)
[ "$mode" = full ] && ports=(5 0)
benches=" ${TX_BENCHES:-scheduler cbs gcl gcl_tables port} "
[[ $benches == *" port "* ]] || ports=()
status=0

run_one() {
  local name=$1 log=$2
  shift 2
  if "$@" $(coverage_file "$(dirname "$log")" "$(basename "$log" .log)") >"$log" 2>&1 && grep -q "^PASS" "$log" && ! grep -q -E "ERROR|Assertion failed|%Error" "$log"; then
    grep "^PASS" "$log"
  else
    echo "FAIL tx $name (log: $log)"
    { grep -m 10 -E "ERROR|FAIL|Assertion|%Error" "$log" || tail -n 5 "$log"; } | sed 's/^/  /'
    status=1
  fi
}

if [[ $benches == *" scheduler "* ]]; then
  obj="$build/scheduler"
  if ! verilator "${flags[@]}" --top-module tb_scheduler --Mdir "$obj" \
    rtl/ct_pkg.sv rtl/ct_cbs.sv rtl/ct_scheduler.sv dv/unit/tx/tb_scheduler.sv >"$obj.build.log" 2>&1; then
    tail -n 20 "$obj.build.log"
    echo "BUILD FAILED"
    exit 2
  fi
  for seed in 1 2; do
    run_one "scheduler seed $seed" "$obj/scheduler.$seed.log" \
      "$obj/tb" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed"
  done
fi

if [[ $benches == *" cbs "* ]]; then
  obj="$build/cbs"
  if ! verilator "${flags[@]}" --top-module tb_cbs --Mdir "$obj" \
    rtl/ct_pkg.sv rtl/ct_cbs.sv dv/unit/tx/tb_cbs.sv >"$obj.build.log" 2>&1; then
    tail -n 20 "$obj.build.log"
    echo "BUILD FAILED"
    exit 2
  fi
  for seed in 1 2 3; do
    run_one "cbs seed $seed" "$obj/cbs.$seed.log" \
      "$obj/tb" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed"
  done
fi

if [[ $benches == *" gcl "* ]]; then
  obj="$build/gcl"
  if ! verilator "${flags[@]}" --top-module tb_gcl_engine --Mdir "$obj" \
    rtl/ct_pkg.sv rtl/ct_gcl_phase.sv rtl/ct_gcl_eval.sv rtl/ct_gcl_countdown.sv rtl/ct_gcl_head.sv rtl/ct_gcl_far.sv rtl/ct_gcl_engine.sv dv/unit/tx/tb_gcl_engine.sv \
    >"$obj.build.log" 2>&1; then
    tail -n 20 "$obj.build.log"
    echo "BUILD FAILED"
    exit 2
  fi
  for entry in "${gcl_tests[@]}"; do
    test=${entry%%:*}
    seed=${entry##*:}
    run_one "gcl $test seed $seed" "$obj/$test.$seed.log" \
      "$obj/tb" +test="$test" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed"
  done
fi

if [[ $benches == *" gcl_tables "* ]]; then
  obj="$build/gcl_tables"
  if ! verilator "${flags[@]}" --top-module tb_gcl_tables --Mdir "$obj" \
    rtl/ct_pkg.sv rtl/ct_ram_sp.sv rtl/ct_gcl_check.sv rtl/ct_gcl_tables.sv dv/unit/tx/tb_gcl_tables.sv \
    >"$obj.build.log" 2>&1; then
    tail -n 20 "$obj.build.log"
    echo "BUILD FAILED"
    exit 2
  fi
  for seed in 1 2; do
    run_one "gcl tables seed $seed" "$obj/tables.$seed.log" \
      "$obj/tb" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed"
  done
fi

for port in "${ports[@]}"; do
  obj="$build/port$port"
  if ! verilator "${flags[@]}" --top-module tb_tx_port -GPORT="$port" --Mdir "$obj" \
    rtl/ct_pkg.sv rtl/ct_gcl_phase.sv rtl/ct_gcl_eval.sv rtl/ct_gcl_countdown.sv rtl/ct_gcl_head.sv rtl/ct_gcl_far.sv rtl/ct_gcl_engine.sv rtl/ct_gcl_window.sv rtl/ct_cbs.sv rtl/ct_scheduler.sv rtl/ct_tx_edit.sv \
    rtl/ct_tx_ctx.sv rtl/ct_tx_port.sv \
    dv/unit/tx/tb_tx_port.sv >"$obj.build.log" 2>&1; then
    tail -n 20 "$obj.build.log"
    echo "BUILD FAILED"
    exit 2
  fi
  for entry in "${tests[@]}"; do
    test=${entry%%:*}
    seed=${entry##*:}
    run_one "$test seed $seed port $port" "$obj/$test.$seed.log" \
      "$obj/tb" +test="$test" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed"
  done
done
exit $status
