#!/usr/bin/env bash
# =============================================================================
# run_model.sh : build and check the Murphi protocol models
# =============================================================================
set -euo pipefail

ROOT=$(cd "$(dirname "$0")/.." && pwd)
BUILD=${BUILD:-$ROOT/build}/model
LIMIT=${MODEL_TIMEOUT:-300}
mkdir -p "$BUILD"

# Tools
if ! command -v rumur >/dev/null; then
  if [ "$(id -u)" = 0 ]; then
    apt-get update -qq && apt-get install -y -qq rumur
  else
    echo "rumur not found: install the Debian package rumur" >&2
    exit 1
  fi
fi
command -v gcc >/dev/null || { echo "gcc not found" >&2; exit 1; }

# Runs: name, model file, constant overrides (NAME=VALUE, comma separated),
# search depth in rules (0 for the whole state space)
RUNS=(
  "lifecycle_traffic ctm_lifecycle.m Recovery=false 0"
  "lifecycle_flush_audit ctm_lifecycle.m DepthCap=1,LinkErrors=false 0"
  "lifecycle_link_error ctm_lifecycle.m DepthCap=1,SideCap=0 0"
  "qm_pipe ctm_qm_pipe.m - 16"
)

status=0
printf '%-22s %-8s %6s %12s %12s %8s\n' run result depth states rules seconds
for run in "${RUNS[@]}"; do
  read -r name file overrides bound <<<"$run"
  src=$BUILD/$name.m
  cp "$ROOT/model/$file" "$src"
  if [ "$overrides" != "-" ]; then
    IFS=, read -ra pairs <<<"$overrides"
    for pair in "${pairs[@]}"; do
      key=${pair%%=*}
      value=${pair#*=}
      grep -Eq "^  $key +:" "$src" || { echo "$name: no constant $key" >&2; exit 1; }
      sed -Ei "s/^(  $key +: *)[^;]+;/\1$value;/" "$src"
    done
  fi

  rumur --quiet --bound "$bound" --output "$BUILD/$name.c" "$src"
  gcc -O2 -mcx16 -pthread -o "$BUILD/$name" "$BUILD/$name.c" 2>"$BUILD/$name.cc.log"

  start=$(date +%s)
  set +e
  timeout "$LIMIT" "$BUILD/$name" >"$BUILD/$name.log" 2>&1
  rc=$?
  set -e
  seconds=$(( $(date +%s) - start ))

  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules' "$BUILD/$name.log" | tail -1 || true)
  result=pass
  if [ $rc -eq 124 ]; then
    result=timeout
  elif [ $rc -ne 0 ] || ! grep -q 'No error found' "$BUILD/$name.log"; then
    result=FAIL
  fi
  printf '%-22s %-8s %6s %12s %12s %8s\n' "$name" "$result" "$bound" \
    "$(awk '{print $1}' <<<"$states")" "$(awk '{print $3}' <<<"$states")" "$seconds"
  if [ "$result" != pass ]; then
    grep -E 'failed|error|deadlock' "$BUILD/$name.log" | head -5 >&2 || true
    status=1
  fi
done
exit $status
