#!/usr/bin/env bash
# =============================================================================
# coverage.sh : line, branch and cover point coverage of the RTL
# =============================================================================
# Runs the tests of dv/tests.list in coverage builds (unit benches and both
# top levels), then the extra top-level tests of dv/coverage/top.list, merges
# the data and reports against the 90 % target. With COVERAGE_REUSE=1 the
# data that make test left with COVERAGE_DATA=$BUILD/coverage/dat is used
# instead of a second run of the list, and every passing entry must have it.
set -uo pipefail
cd "$(dirname "$0")/.."
root=$PWD
build=${BUILD:-$root/build}
out=$build/coverage
data=$out/dat
tests=dv/tests.list
extra=dv/coverage/top.list
exclusions=dv/coverage/exclusions.txt
failed=0

rm -rf "$out/annotated" "$out/extra"
mkdir -p "$data"

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
if [[ -z ${COVERAGE_REUSE:-} ]]; then
  rm -f "$data"/*.dat "$data"/*.dat.failed
  BUILD=$build COVERAGE_DATA=$data scripts/run_tests.sh "$tests" | tee "$out/tests.txt"
  [[ ${PIPESTATUS[0]} -eq 0 ]] || failed=$((failed + 1))
else
  # Every test that make test passed must have left its data
  missing=0
  for verdict in "$build"/logs/*.verdict; do
    id=$(basename "$verdict" .verdict)
    if grep -q "^PASS" "$verdict" && [[ ! -f $data/$id.dat ]]; then
      echo "coverage: no data from make test for $id"
      missing=$((missing + 1))
    fi
  done
  if ! ls "$data"/*.dat > /dev/null 2>&1 || [[ $missing -gt 0 ]]; then
    echo "coverage: COVERAGE_REUSE set, but make test left no complete data in $data"
    failed=$((failed + 1))
  fi
fi

if grep -qE "^(top|unit) " "$extra"; then
  echo "coverage: extra tests of $extra"
  BUILD=$build COVERAGE_DATA=$data scripts/run_tests.sh "$extra" | tee "$out/extra.txt"
  [[ ${PIPESTATUS[0]} -eq 0 ]] || failed=$((failed + 1))
fi

# -----------------------------------------------------------------------------
# Merge, annotate, report
# -----------------------------------------------------------------------------
shopt -s nullglob
dats=("$data"/*.dat)
if [[ ${#dats[@]} -eq 0 ]]; then
  echo "coverage: no data"
  exit 1
fi
verilator_coverage --write "$out/merged.dat" "${dats[@]}" > "$out/merge.log" 2>&1 || {
  cat "$out/merge.log"
  exit 1
}
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" \
  > "$out/annotate.log" 2>&1

python3 dv/coverage/summarize.py --root "$root" --data "$out/merged.dat" \
  --exclusions "$exclusions" --required dv/coverage/required.txt --logs "$build/logs" \
  --target 90 --missed "$out/missed.txt" | tee "$out/summary.txt"
status=${PIPESTATUS[0]}

if [[ $failed -gt 0 ]]; then
  echo "coverage: a test run failed, and the data of its failing tests is left out"
  exit 1
fi
exit "$status"
