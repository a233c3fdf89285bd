#!/usr/bin/env bash
# usage: GOLD=TREE prove.sh HARNESS MODULE REGISTERS [FILE...]
# Run in the copy of a planted fault. Proves by induction that rtl/MODULE.sv of the copy and of
# the unchanged tree at GOLD have the same outputs, with dv/mutants/HARNESS.sv. Every register of
# the module must agree between the two, except the REGISTERS (comma-separated), whose relation
# the harness gives. The FILEs are the other sources the module needs, the same in both trees.
set -euo pipefail
harness=$1
module=$2
own=$3
shift 3
export TMPDIR=${TMPDIR:-/tmp}

[ -n "${GOLD:-}" ] && [ -f "$GOLD/rtl/$module.sv" ] || { echo "no unchanged tree in GOLD"; exit 1; }
work=build/equiv/$harness
rm -rf "$work"
mkdir -p "$work"

# the two versions side by side under their own names
for side in gold gate; do
  tree=.
  [ "$side" = gold ] && tree=$GOLD
  sed -E "s/^module $module\b/module ${module}_$side/" "$tree/rtl/$module.sv" >"$work/${module}_$side.sv"
  grep -q "^module ${module}_$side\b" "$work/${module}_$side.sv" || { echo "module $module not found"; exit 1; }
done

# shared sources are read once, so they must not differ
shared=(rtl/ct_assert.svh rtl/ct_pkg.sv "$@")
for file in "${shared[@]}"; do
  cmp -s "$GOLD/$file" "$file" || { echo "$file differs from the unchanged tree"; exit 1; }
  cp "$file" "$work/"
done
cp "dv/mutants/$harness.sv" "$work/"
sources=$(for file in "${shared[@]}"; do [ "${file##*.}" = sv ] && basename "$file"; done | tr '\n' ' ')

# registers of the module and its children, without the blocking temporaries that Yosys keeps as
# flip-flops under names that start with $
(cd "$work" && yosys -q -p "read_slang --top ${module}_gold $sources ${module}_gold.sv; proc; flatten;
  select -write registers.txt t:*dff* %co:+[Q] w:* %i" >/dev/null)
tr ',' '\n' <<<"$own" >"$work/own.txt"
sed 's|^[^/]*/||' "$work/registers.txt" | grep -v '^\$' | sort >"$work/all.txt"
if [ -n "$(sort "$work/own.txt" | comm -23 - "$work/all.txt")" ]; then
  echo "not a register of $module: $own"
  exit 1
fi
grep -vxF -f "$work/own.txt" "$work/all.txt" | sed 's/.*/assert (gold.& == gate.&);/' >"$work/same_registers.svh"

cat >"$work/$harness.sby" <<END
[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --top $harness $sources ${module}_gold.sv ${module}_gate.sv $harness.sv
prep -top $harness

[files]
$(cd "$work" && ls *.sv *.svh)
END

start=$(date +%s)
status=ERROR
if (cd "$work" && sby -f -d run "$harness.sby" >sby.log 2>&1); then
  status=PASS
elif [ -f "$work/run/status" ]; then
  status=$(awk '{ print $1 }' "$work/run/status")
fi
echo "equivalence of $module by $harness: $status in $(($(date +%s) - start)) s, $(wc -l <"$work/same_registers.svh") registers equal"
[ "$status" = PASS ] || { tail -n 20 "$work/sby.log"; exit 1; }
