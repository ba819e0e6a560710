#!/usr/bin/env bash
# =============================================================================
# run_models.sh: build and check the protocol models
# =============================================================================
set -uo pipefail

out_dir=${1:-build/model}
here=$(cd "$(dirname "$0")" && pwd)
time_limit=300
compiler=${CC:-cc}
mkdir -p "$out_dir"

if ! command -v rumur >/dev/null; then
  echo "MODEL FAILED: rumur is not installed (Debian package rumur)"
  exit 1
fi
if ! command -v "$compiler" >/dev/null; then
  echo "MODEL FAILED: no C compiler ($compiler)"
  exit 1
fi

# -----------------------------------------------------------------------------
# One model: generate, compile, check
# -----------------------------------------------------------------------------
# The verifier runs on one thread, so the run times are those of one core.
run_model() {
  local model=$1
  local log=$out_dir/$model.log
  local start end status states

  if ! rumur --threads 1 --deadlock-detection stuck "$here/$model.m" \
       --output "$out_dir/$model.c" > "$out_dir/$model.gen.log" 2>&1; then
    echo "MODEL FAILED: $model does not translate (see $out_dir/$model.gen.log)"
    return 1
  fi
  if ! "$compiler" -O2 -mcx16 -o "$out_dir/$model" "$out_dir/$model.c" -lpthread \
       > "$out_dir/$model.cc.log" 2>&1; then
    echo "MODEL FAILED: $model does not compile (see $out_dir/$model.cc.log)"
    return 1
  fi

  start=$(date +%s.%N)
  timeout "$time_limit" "$out_dir/$model" > "$log" 2>&1
  status=$?
  end=$(date +%s.%N)

  if [ "$status" -eq 124 ]; then
    echo "MODEL FAILED: $model ran past ${time_limit} s and must be cut down"
    return 1
  fi
  states=$(sed -n 's/^[[:space:]]*\([0-9][0-9]*\) states, \([0-9][0-9]*\) rules fired.*/\1 states, \2 rules/p' "$log")
  if [ "$status" -ne 0 ] || ! grep -q "No error found" "$log" || [ -z "$states" ]; then
    echo "MODEL FAILED: $model (exit $status, see $log)"
    grep -m 3 -E "failed|error|deadlock" "$log" | sed 's/^[[:space:]]*/  /'
    return 1
  fi
  awk -v model="$model" -v states="$states" -v start="$start" -v end="$end" \
    'BEGIN { printf "MODEL PASSED: %s (%s, %.1f s)\n", model, states, end - start }'
}

# -----------------------------------------------------------------------------
# All models
# -----------------------------------------------------------------------------
failed=0
for model in preempt result_stream packet_framing; do
  run_model "$model" || failed=1
done
exit $failed
