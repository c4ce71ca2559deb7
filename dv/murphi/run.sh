#!/usr/bin/env bash
# Protocol model checks
set -u -o pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
source_dir="$root/dv/murphi"
build_dir="${MODEL_BUILD_DIR:-$root/build/murphi}"
limit_seconds=300
models="${MODEL_NAMES:-evb_protocol:CLASS_SETUP=0 evb_protocol:CLASS_SETUP=1 evb_id_lane evb_out_of_order evb_hold:WITH_RESET=1 evb_hold:WITH_RESET=0}"

# Verifier threads, 0 for every core
threads=${MODEL_THREADS:-0}

# Check the tools
for tool in rumur cc timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "model: $tool not found (install the rumur package)" >&2
    exit 1
  fi
done
mkdir -p "$build_dir"

status=0
for entry in $models; do
  model=${entry%%:*}
  source="$source_dir/$model.m"

  # Set one constant of the model for a run of its own
  if [ "$entry" != "$model" ]; then
    setting=${entry#*:}
    name=${setting%%=*}
    value=${setting#*=}
    model="${model}_${name,,}_${value}"
    echo "model: $model: setting $name to $value"
    sed "s/^\(  $name: \).*;/\1$value;/" "$source" >"$build_dir/$model.m"
    if ! grep -q "^  $name: $value;" "$build_dir/$model.m"; then
      echo "model: $model: constant $name not found" >&2
      status=1
      continue
    fi
    source="$build_dir/$model.m"
  fi

  echo "model: $model: generating the verifier"
  if ! rumur --threads "$threads" --deadlock-detection stuck --output "$build_dir/$model.c" "$source"; then
    echo "model: $model: rumur failed" >&2
    status=1
    continue
  fi

  # Compile without host-specific tuning
  echo "model: $model: compiling"
  if ! cc -O2 -mcx16 -o "$build_dir/$model" "$build_dir/$model.c" -lpthread; then
    echo "model: $model: compile failed" >&2
    status=1
    continue
  fi

  echo "model: $model: checking (limit ${limit_seconds} s)"
  start=$(date +%s)
  timeout "$limit_seconds" "$build_dir/$model" >"$build_dir/$model.log" 2>&1
  result=$?
  elapsed=$(( $(date +%s) - start ))
  summary=$(grep -E '^[[:space:]]*[0-9]+ states' "$build_dir/$model.log" | tail -n 1 | sed 's/^[[:space:]]*//')

  # Pass only on a completed run with no error
  if [ "$result" -eq 124 ]; then
    echo "model: $model: FAIL, did not complete in ${limit_seconds} s" >&2
    status=1
  elif [ "$result" -ne 0 ] || ! grep -q 'No error found' "$build_dir/$model.log"; then
    echo "model: $model: FAIL after ${elapsed} s, trace in $build_dir/$model.log" >&2
    grep -A 2 'error trace for' "$build_dir/$model.log" >&2
    status=1
  else
    echo "model: $model: pass, $summary (wall ${elapsed} s)"
  fi
done

exit $status
