#!/usr/bin/env bash
# =============================================================================
# run_models.sh: build and check the protocol models
# =============================================================================
set -euo pipefail

out_dir=${1:-build/model}
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out_dir"

if ! command -v rumur >/dev/null; then
  echo "MODEL FAILED: rumur is not installed (Debian package rumur)"
  exit 1
fi

status=0
for model in preempt result_stream; do
  rumur --deadlock-detection stuck "$here/$model.m" --output "$out_dir/$model.c"
  cc -O2 -mcx16 -o "$out_dir/$model" "$out_dir/$model.c" -lpthread
  if timeout 300 "$out_dir/$model" > "$out_dir/$model.log" 2>&1 \
     && grep -q "No error found" "$out_dir/$model.log"; then
    echo "MODEL PASSED: $model ($(grep -h 'states,' "$out_dir/$model.log" | xargs))"
  else
    echo "MODEL FAILED: $model (see $out_dir/$model.log)"
    status=1
  fi
done
exit $status
