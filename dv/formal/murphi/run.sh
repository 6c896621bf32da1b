#!/bin/bash
# Model-check the Murphi models with rumur
set -euo pipefail
here=$(cd "$(dirname "$0")" && pwd)
out=${BUILD:-build}/murphi
mkdir -p "$out"
status=0
# MODEL_THREADS caps the checker's threads, and 0 (the default) uses them all.
# MODEL_TIMEOUT limits each model's wall time in seconds. The pipeline model
# took 300 to 325 s on two threads of a loaded machine, most of it the
# liveness check.
# The pipeline model has a free-running clock rule, so stranding is checked by
# its invariants and its liveness property rather than by stuttering detection.
declare -A deadlock=([read_protocol]=stuttering [lookup_pipeline]=stuck)
for model in read_protocol lookup_pipeline; do
  rumur --threads "${MODEL_THREADS:-0}" --deadlock-detection "${deadlock[$model]}" \
    --output "$out/$model.c" "$here/$model.m"
  cc -O2 -mcx16 -o "$out/$model" "$out/$model.c" -lpthread
  if timeout "${MODEL_TIMEOUT:-900}" "$out/$model" > "$out/$model.log" 2>&1; then
    tail -n 4 "$out/$model.log"
    echo "model $model: PASS"
  else
    tail -n 40 "$out/$model.log"
    echo "model $model: FAIL"
    status=1
  fi
done
exit $status
