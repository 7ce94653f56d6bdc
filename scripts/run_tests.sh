#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : build and run the tests of a list, count the results
# =============================================================================
# List lines: "unit NAME [xfail]" or "top BUILD TEST SEED [+plusargs] [xfail]".
# A test passes only on its own final "TEST PASSED" line; no line is a failure.
# An xfail entry is a listed known issue: its failure is reported, not counted.
set -uo pipefail
cd "$(dirname "$0")/.."
list=${1:?list file}
build=${BUILD:-$PWD/build}
limit=${TEST_TIMEOUT:-1200}
mkdir -p "$build/logs"

passed=0
failed=0
known=0

run_one() {
  local log=$1
  shift
  timeout "$limit" "$@" > "$log" 2>&1
  local rc=$?
  local verdict
  verdict=$(grep -E "^TEST (PASSED|FAILED)" "$log" | tail -1)
  if [[ $rc -eq 0 && $verdict == "TEST PASSED"* ]]; then
    return 0
  fi
  [[ $rc -eq 124 ]] && echo "TIMEOUT after ${limit}s" >> "$log"
  return 1
}

while read -r kind a b c d rest; do
  [[ -z "${kind:-}" || $kind == \#* ]] && continue
  xfail=0
  case $kind in
    unit)
      id="unit-$a"
      [[ ${b:-} == xfail ]] && xfail=1
      cmd=(make --no-print-directory unit T="$a" BUILD="$build")
      ;;
    top)
      id="top-$a-$b-$c"
      plusargs=()
      for word in ${d:-} ${rest:-}; do
        if [[ $word == xfail ]]; then
          xfail=1
        else
          plusargs+=("$word")
        fi
      done
      cmd=(env BUILD_TOP="$build/top" dv/top/run.sh "$a" "$b" "$c" "${plusargs[@]}")
      ;;
    *)
      echo "unparsed list line: $kind $a $b $c"
      failed=$((failed + 1))
      continue
      ;;
  esac
  log="$build/logs/$id.log"
  start=$(date +%s)
  if run_one "$log" "${cmd[@]}"; then
    printf 'PASS  %-40s %4ss\n' "$id" $(( $(date +%s) - start ))
    passed=$((passed + 1))
  elif [[ $xfail -eq 1 ]]; then
    printf 'KNOWN %-40s %4ss  (listed in known issues)\n' "$id" $(( $(date +%s) - start ))
    known=$((known + 1))
  else
    printf 'FAIL  %-40s %4ss  %s\n' "$id" $(( $(date +%s) - start )) \
      "$(grep -E '^TEST FAILED|Error|error|TIMEOUT' "$log" | head -1)"
    failed=$((failed + 1))
  fi
done < "$list"

[[ $known -gt 0 ]] && echo "$known known-issue tests failed as listed"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
