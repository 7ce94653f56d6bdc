#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : build and run the tests of a list in parallel, count results
# =============================================================================
# List lines: "unit NAME [xfail]" or "top BUILD TEST SEED [+plusargs] [xfail]".
# A test passes only on its own final "TEST PASSED" line; no line is a failure.
# An xfail entry is a listed known issue: its failure is reported, not counted.
# The top-level builds and the unit benches are built side by side first, then
# the top-level tests run side by side on every core.
set -uo pipefail
cd "$(dirname "$0")/.."
list=${1:?list file}
build=${BUILD:-$PWD/build}
limit=${TEST_TIMEOUT:-1200}
cores=$(nproc)
slots=${TEST_SLOTS:-$cores}
half=$(( cores > 1 ? cores / 2 : 1 ))
results=$build/results
mkdir -p "$build/logs"
rm -rf "$results"
mkdir -p "$results"

# One test: run it, write "verdict id seconds note" to its result file
run_one() {
  local index=$1 id=$2 xfail=$3
  shift 3
  local log=$build/logs/$id.log
  local start rc verdict note
  start=$(date +%s)
  timeout "$limit" "$@" > "$log" 2>&1
  rc=$?
  verdict=$(grep -E "^TEST (PASSED|FAILED)" "$log" | tail -1)
  if [[ $rc -eq 0 && $verdict == "TEST PASSED"* ]]; then
    note=PASS
  else
    [[ $rc -eq 124 ]] && echo "TIMEOUT after ${limit}s" >> "$log"
    if [[ $xfail -eq 1 ]]; then note=KNOWN; else note=FAIL; fi
  fi
  printf '%s %s %s %s\n' "$note" "$id" $(( $(date +%s) - start )) \
    "$(grep -E '^TEST FAILED|Error|error|TIMEOUT' "$log" | head -1)" > "$results/$index"
}

# Parse the list
ids=()
kinds=()
xfails=()
cmds=()
declare -A top_builds=()
declare -A id_seen=()
parse_errors=0
index=0
while read -r kind a b c d rest; do
  [[ -z "${kind:-}" || $kind == \#* ]] && continue
  xfail=0
  case $kind in
    unit)
      id="unit-$a"
      [[ ${b:-} == xfail ]] && xfail=1
      cmd="make --no-print-directory unit T=$a BUILD=$build JOBS=$half"
      ;;
    top)
      id="top-$a-$b-$c"
      plusargs=""
      for word in ${d:-} ${rest:-}; do
        if [[ $word == xfail ]]; then
          xfail=1
        else
          plusargs+=" $word"
        fi
      done
      top_builds[$a]=1
      cmd="env BUILD_TOP=$build/top dv/top/run.sh $a $b $c$plusargs"
      ;;
    *)
      echo "unparsed list line: $kind $a $b $c"
      parse_errors=$((parse_errors + 1))
      continue
      ;;
  esac
  # A test listed twice with other plusargs gets its own log
  [[ -n ${id_seen[$id]:-} ]] && id="$id-$index"
  id_seen[$id]=1
  ids[index]=$id
  kinds[index]=$kind
  xfails[index]=$xfail
  cmds[index]=$cmd
  index=$((index + 1))
done < "$list"
count=$index

# Top-level builds in the background, unit tests beside them
declare -A build_pid=()
for top in "${!top_builds[@]}"; do
  CTM_BUILD_ONLY=1 JOBS=$half BUILD_TOP=$build/top dv/top/run.sh "$top" build \
    > "$build/logs/build-top-$top.log" 2>&1 &
  build_pid[$top]=$!
done

unit_pids=()
for ((i = 0; i < count; i++)); do
  [[ ${kinds[i]} == unit ]] || continue
  while [[ $(jobs -rp | wc -l) -ge $(( ${#top_builds[@]} + half )) ]]; do
    wait -n
  done
  # shellcheck disable=SC2086
  run_one "$i" "${ids[i]}" "${xfails[i]}" ${cmds[i]} &
  unit_pids+=($!)
done

declare -A build_ok=()
for top in "${!build_pid[@]}"; do
  if wait "${build_pid[$top]}"; then
    build_ok[$top]=1
  else
    build_ok[$top]=0
    echo "top-level build $top failed, see $build/logs/build-top-$top.log"
  fi
done

# Top-level tests on every core
for ((i = 0; i < count; i++)); do
  [[ ${kinds[i]} == top ]] || continue
  top=$(cut -d' ' -f4 <<< "${cmds[i]}")
  if [[ ${build_ok[$top]} -ne 1 ]]; then
    note=FAIL
    [[ ${xfails[i]} -eq 1 ]] && note=KNOWN
    printf '%s %s 0 %s\n' "$note" "${ids[i]}" "build failed" > "$results/$i"
    continue
  fi
  while [[ $(jobs -rp | wc -l) -ge $slots ]]; do
    wait -n
  done
  # shellcheck disable=SC2086
  run_one "$i" "${ids[i]}" "${xfails[i]}" ${cmds[i]} &
done
wait

# Results in list order
passed=0
failed=$parse_errors
known=0
for ((i = 0; i < count; i++)); do
  if [[ ! -f $results/$i ]]; then
    printf 'FAIL  %-40s %4ss  %s\n' "${ids[i]}" 0 "no result"
    failed=$((failed + 1))
    continue
  fi
  read -r note id seconds detail < "$results/$i"
  case $note in
    PASS)
      printf 'PASS  %-40s %4ss\n' "$id" "$seconds"
      passed=$((passed + 1))
      ;;
    KNOWN)
      printf 'KNOWN %-40s %4ss  (listed in known issues)\n' "$id" "$seconds"
      known=$((known + 1))
      ;;
    *)
      printf 'FAIL  %-40s %4ss  %s\n' "$id" "$seconds" "$detail"
      failed=$((failed + 1))
      ;;
  esac
done

[[ $known -gt 0 ]] && echo "$known known-issue tests failed as listed"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
