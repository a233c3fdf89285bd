#!/usr/bin/env bash
# Usage: bash model/run.sh BUILD_DIR
set -u

if [ $# -ne 1 ]; then
  echo "usage: $0 BUILD_DIR" >&2
  exit 2
fi
here=$(cd "$(dirname "$0")" && pwd)
build=$(mkdir -p "$1" && cd "$1" && pwd)

# name, model, expected outcome (pass or the error text), constant overrides
checks=(
  "protocol_vector|recovery_protocol.m|pass|"
  "protocol_match|recovery_protocol.m|pass|USE_VECTOR:false"
  "protocol_naive_commit|recovery_protocol.m|passed twice under one recovery state|NAIVE_COMMIT:true"
  "protocol_late_copy|recovery_protocol.m|passed twice under one recovery state|SEQ_SPACE:8,SEQ_HALF:4,MAX_AGE:5"
  "pipeline|recovery_pipeline.m|pass|"
  "pipeline_no_forward|recovery_pipeline.m|pipeline state differs|FORWARD:false"
  "pipeline_forward_over_reset|recovery_pipeline.m|pipeline state differs|RESET_OVERRIDES_FORWARD:false"
  "pipeline_sweep_no_write|recovery_pipeline.m|idle table equals the sequential state|SWEEP_WRITES:false"
)

run_check() {
  local name=$1 model=$2 overrides=$3
  local dir="$build/$name"
  mkdir -p "$dir"
  cp "$here/$model" "$dir/model.m"
  local item key value
  for item in ${overrides//,/ }; do
    key=${item%%:*}
    value=${item#*:}
    sed -i -E "s/^(  $key : )[^;]+;/\1$value;/" "$dir/model.m"
  done
  rumur --threads 1 --pack-state off --output "$dir/model.c" "$dir/model.m" >"$dir/rumur.log" 2>&1 &&
    cc -O2 -mcx16 -o "$dir/verifier" "$dir/model.c" -lpthread >"$dir/cc.log" 2>&1 &&
    { /usr/bin/time -f "%e" -o "$dir/seconds" "$dir/verifier" >"$dir/verifier.log" 2>&1; echo $? >"$dir/status"; }
}

for entry in "${checks[@]}"; do
  IFS='|' read -r name model expect overrides <<<"$entry"
  run_check "$name" "$model" "$overrides" &
done
wait

failed=0
for entry in "${checks[@]}"; do
  IFS='|' read -r name model expect overrides <<<"$entry"
  dir="$build/$name"
  log="$dir/verifier.log"
  states=$(grep -Eo '^[[:space:]]*[0-9]+ states' "$log" 2>/dev/null | tail -1 | tr -dc '0-9')
  seconds=$(tail -1 "$dir/seconds" 2>/dev/null || echo "?")
  if [ ! -f "$dir/status" ]; then
    verdict="BUILD FAILED"
    failed=1
  elif [ "$expect" = "pass" ]; then
    if [ "$(cat "$dir/status")" = 0 ] && grep -q "No error found" "$log"; then
      verdict="PASS"
    else
      verdict="FAIL (see $log)"
      failed=1
    fi
  elif grep -q "$expect" "$log"; then
    verdict="PASS (counterexample found as expected)"
  else
    verdict="FAIL (expected counterexample missing, see $log)"
    failed=1
  fi
  printf '%-28s %10s states %8s s  %s\n' "$name" "${states:-?}" "$seconds" "$verdict"
done
exit $failed
