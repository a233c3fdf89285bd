#!/usr/bin/env bash
# usage: elab.sh BUILD_DIR [JOBS]
# Runs lint/elab_unit.ys on every direct child of ct_switch and lint/elab.ys on the top, side by side.
set -uo pipefail
cd "$(dirname "$0")/.."
build=${1:-build/elab}
jobs=${2:-4}
mkdir -p "$build"

slang --top ct_switch -f rtl/ct_switch.f -Wunassigned-variable -Werror=unassigned-variable || exit 1

# units are the modules that ct_switch instantiates
units=$(grep -oE '^\s*ct_[a-z0-9_]+\s+(#\(|u_[a-z0-9_]+\s*\()' rtl/ct_switch.sv |
  grep -oE 'ct_[a-z0-9_]+' | sort -u)
[ -n "$units" ] || { echo "FAIL elab: no units found in rtl/ct_switch.sv"; exit 1; }
ports=$(sed -nE 's/^\s*localparam int unsigned NUM_PORTS = ([0-9]+);.*/\1/p' rtl/ct_pkg.sv)
[ -n "$ports" ] || { echo "FAIL elab: NUM_PORTS not found in rtl/ct_pkg.sv"; exit 1; }

# one run per unit, and one per PORT value where the unit has that parameter; the decision
# pipeline and the lookup stage take longest, so they start first
: >"$build/runs.list"
for unit in ct_decide ct_classify $units; do
  grep -q "^$unit " "$build/runs.list" && continue
  if grep -qE '^\s*parameter int unsigned PORT\b' "rtl/$unit.sv"; then
    for ((port = 0; port < ports; port++)); do echo "$unit $port" >>"$build/runs.list"; done
  else
    echo "$unit -" >>"$build/runs.list"
  fi
done
: >"$build/stubs.args"
: >"$build/top.args"
for unit in $units; do
  echo "--top $unit" >>"$build/stubs.args"
  echo "--blackboxed-module $unit" >>"$build/top.args"
done

run_unit() {
  local unit=$1 port=$2 name=$1 top="--top $1"
  if [ "$port" != - ]; then
    name="${unit}_$port"
    top="$top -G PORT=$port"
  fi
  sed -e "s|@TOP@|$top|" -e "s|@MODULE@|$unit|" lint/elab_unit.ys >"$build/$name.ys"
  if yosys -q -l "$build/$name.log" -s "$build/$name.ys" >/dev/null 2>&1; then
    echo "PASS elab $name"
  else
    echo "FAIL elab $name (log: $build/$name.log)"
    grep -E "ERROR|Warning" "$build/$name.log" | head -n 20
  fi
}
export -f run_unit
export build

start=$(date +%s)
xargs -P "$jobs" -L 1 bash -c 'run_unit "$0" "$1"' <"$build/runs.list" >"$build/units.log" &
units_pid=$!

sed "s|@BUILD@|$build|g" lint/elab.ys >"$build/top.ys"
if yosys -q -l "$build/top.log" -s "$build/top.ys" >/dev/null 2>&1; then
  echo "PASS elab ct_switch (units as blackboxes)"
  top_ok=1
else
  echo "FAIL elab ct_switch (log: $build/top.log)"
  grep -E "ERROR|Warning" "$build/top.log" | head -n 20
  top_ok=0
fi
wait "$units_pid"
sort "$build/units.log"
echo "elab wall time: $(($(date +%s) - start)) s"

runs=$(wc -l <"$build/runs.list")
passed=$(grep -c "^PASS elab" "$build/units.log")
[ "$top_ok" -eq 1 ] && [ "$passed" -eq "$runs" ]
