#!/bin/bash
# Build and check the texel cache Murphi models with rumur.
# Exits non-zero on a violation, a deadlock, a time-out or a missing tool.
set -u

here="$(cd "$(dirname "$0")" && pwd)"
root="${CPT_ROOT:-$(cd "$here/../.." && pwd)}"
out="${MODEL_BUILD_DIR:-$root/build/model}"
limit="${MODEL_TIME_LIMIT:-300}"
threads="${MODEL_THREADS:-2}"
models="fill_protocol tag_pipeline"

if ! command -v rumur >/dev/null 2>&1; then
  echo "rumur not found, installing the Debian package"
  if [ "$(id -u)" -eq 0 ]; then
    apt-get update -q && apt-get install -y -q rumur
  else
    sudo apt-get update -q && sudo apt-get install -y -q rumur
  fi
fi
for tool in rumur cc timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "FAIL: $tool is not available"
    exit 2
  fi
done

mkdir -p "$out"
status=0
for m in $models; do
  log="$out/$m.log"
  if ! rumur --colour off --threads "$threads" --output "$out/$m.c" "$here/$m.m"; then
    echo "FAIL: $m: rumur could not generate the verifier"
    status=1
    continue
  fi
  if ! cc -O2 -mcx16 -o "$out/$m" "$out/$m.c" -lpthread; then
    echo "FAIL: $m: the verifier does not compile"
    status=1
    continue
  fi
  start=$(date +%s)
  timeout "$limit" "$out/$m" >"$log" 2>&1
  rc=$?
  secs=$(($(date +%s) - start))
  states=$(grep -E '^[[:space:]]*[0-9]+ states' "$log" | tail -1 | awk '{print $1}')
  if [ $rc -eq 124 ]; then
    echo "FAIL: $m: time-out after ${limit}s (log $log)"
    status=1
  elif [ $rc -ne 0 ] || ! grep -q "No error found" "$log"; then
    echo "FAIL: $m: exit $rc, $(grep -m1 -A2 'error trace for the error' "$log" | sed -n 3p | sed 's/^[[:space:]]*//') (log $log)"
    status=1
  else
    echo "PASS: $m: ${states:-?} states in ${secs}s"
  fi
done
exit $status
