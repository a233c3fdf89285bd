#!/bin/sh
# usage: model_check.sh BUILD_DIR [SEED]
# Checks the reference model alone: directed self-test, then generated pcaps through the model with
# the egress headers decoded by tshark.
set -e
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
build=$1
seed=${2:-1}
mkdir -p "$build"
cd "$root"

sources="rtl/ct_pkg.sv dv/model/ct_model_pkg.sv"
# the model uses only part of the package's constants
flags="--binary --timing -Wall -Wno-UNUSEDPARAM +incdir+rtl +incdir+dv/model"

verilator $flags $sources dv/model/ct_model_selftest.sv --top-module ct_model_selftest \
  -Mdir "$build/selftest" -o selftest > "$build/selftest_build.log"
(cd "$build" && ./selftest/selftest > selftest.log)
grep -q "^PASS" "$build/selftest.log" || { tail -20 "$build/selftest.log"; exit 1; }
echo "model selftest: PASS"

verilator $flags $sources dv/model/ct_model_sched_selftest.sv --top-module ct_model_sched_selftest \
  -Mdir "$build/sched_selftest" -o selftest > "$build/sched_selftest_build.log"
(cd "$build" && ./sched_selftest/selftest > sched_selftest.log)
grep -q "^PASS" "$build/sched_selftest.log" || { tail -20 "$build/sched_selftest.log"; exit 1; }
echo "scheduling model selftest: PASS"

verilator $flags $sources dv/model/ct_model_tsn_selftest.sv --top-module ct_model_tsn_selftest \
  -Mdir "$build/tsn_selftest" -o selftest > "$build/tsn_selftest_build.log"
(cd "$build" && ./tsn_selftest/selftest > tsn_selftest.log)
grep -q "^PASS" "$build/tsn_selftest.log" || { tail -20 "$build/tsn_selftest.log"; exit 1; }
echo "model selftest of gates, meters and recovery: PASS"

verilator $flags $sources dv/model/ct_model_pcap_loop.sv --top-module ct_model_pcap_loop \
  -Mdir "$build/loop" -o loop > "$build/loop_build.log"
rm -rf "$build/pcap_in" "$build/pcap_out"
mkdir -p "$build/pcap_out"
python3 dv/tests/cases/gen_frames.py "$build/pcap_in" --seed "$seed" --count 200 > /dev/null
"$build/loop/loop" +in="$build/pcap_in" +out="$build/pcap_out" > "$build/loop.log"
grep -q "^PASS" "$build/loop.log" || { tail -20 "$build/loop.log"; exit 1; }
python3 dv/tools/tshark_check.py "$build/pcap_out"
