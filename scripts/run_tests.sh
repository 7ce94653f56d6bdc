#!/usr/bin/env bash
# =============================================================================
# run_tests.sh : build and run the tests of a list in parallel, count results
# =============================================================================
# List lines: "unit NAME [+plusargs] [xfail]" or
# "top BUILD TEST SEED [+plusargs] [xfail]".
# A test passes only on its own final "TEST PASSED" line; no line is a failure.
# An xfail entry is a listed known issue: its failure is reported, not counted.
# Tests start in list order as slots free up, a top-level test once its build
# is done, so the list names the longest tests first. Each result gives the
# wall and the CPU seconds (user and system) of the test, build included for
# a unit test. Top-level builds compile with TEST_BUILD_JOBS threads, half the
# cores by default, and unit benches with two. COVERAGE_DATA names a folder:
# the tests then run in coverage builds and each passing test leaves its data
# there as <id>.dat. CTM_SLOTS names a folder of slot files that several lists
# share.
set -uo pipefail
cd "$(dirname "$0")/.."
list=${1:?list file}
build=${BUILD:-$PWD/build}
limit=${TEST_TIMEOUT:-3600}
cores=$(nproc)
slots=${TEST_SLOTS:-$cores}
half=$(( cores > 1 ? cores / 2 : 1 ))
build_jobs=${TEST_BUILD_JOBS:-$half}
unit_jobs=$(( build_jobs < 2 ? build_jobs : 2 ))
results=$build/results
coverage=${COVERAGE_DATA:-}
mkdir -p "$build/logs"
rm -rf "$results"
mkdir -p "$results"

# CPU seconds of the children of a shell, user plus system, from the output
# of the times builtin. The builtin must write to a file in the shell that ran
# the test, because a pipe or command substitution runs it in a fresh fork.
cpu_seconds() {
  awk 'NR == 2 {
    total = 0
    for (field = 1; field <= 2; field++) {
      split($field, part, "m")
      sub(/s$/, "", part[2])
      total += part[1] * 60 + part[2]
    }
    printf "%d", total + 0.5
  }' "$1"
}

# -----------------------------------------------------------------------------
# Shared slots
# -----------------------------------------------------------------------------
# With CTM_SLOTS set, a test holds a lock on one slot file of that folder while
# it runs, so that several lists running at once (the tests and every mutant of
# .ci/run) share the cores. The lock belongs to the open file, so the test
# keeps it after the scheduler closes its own copy. A list of CTM_SLOT_RANK low
# leaves a free slot to a waiting list of rank high, whose wait is marked by a
# want file. Top-level builds take no slot, so they start at once.
#
# A list of rank low also builds a unit bench under a lock named after the
# bench, taken before its slot. Benches of one kind (the mutants of one unit)
# then compile one after another, and all but the first find most of their
# objects in ccache instead of compiling them side by side.
pool=${CTM_SLOTS:-}
rank=${CTM_SLOT_RANK:-high}
slot_fd=""
bench_fd=""

# A live process other than this one waits for a slot with rank high
high_waiting() {
  local want pid
  for want in "$pool"/want.*; do
    [[ -e $want ]] || continue
    pid=${want##*.}
    [[ $pid != "$$" ]] && kill -0 "$pid" 2> /dev/null && return 0
  done
  return 1
}

# Waits for a free slot and leaves its lock open as slot_fd
take_slot() {
  local file
  [[ -z $pool ]] && return 0
  [[ $rank == high ]] && : > "$pool/want.$$"
  while true; do
    if [[ $rank == high ]] || ! high_waiting; then
      for file in "$pool"/slot.*; do
        exec {slot_fd}> "$file"
        if flock -n "$slot_fd"; then
          rm -f "$pool/want.$$"
          return 0
        fi
        exec {slot_fd}>&-
      done
    fi
    sleep 1
  done
}

take_bench() {
  exec {bench_fd}> "$pool/bench.$1"
  flock "$bench_fd"
}

give_bench() {
  if [[ -n $bench_fd ]]; then
    exec {bench_fd}>&-
    bench_fd=""
  fi
}

give_slot() {
  if [[ -n $slot_fd ]]; then
    exec {slot_fd}>&-
    slot_fd=""
  fi
}

# One test: run it, write "verdict id wall cpu note" to its result file. The
# plusargs of a unit test reach its simulation through ARGS of make unit.
run_one() {
  local index=$1 id=$2 xfail=$3
  export ARGS=$4
  shift 4
  local log=$build/logs/$id.log
  local start rc verdict note left
  start=$(date +%s)
  if [[ -n $coverage ]]; then
    if [[ $id == unit-* ]]; then
      ARGS+=" +verilator+coverage+file+$coverage/$id.dat"
    else
      set -- "$@" "+verilator+coverage+file+$coverage/$id.dat"
    fi
  fi
  if [[ -n $bench_fd ]]; then
    # Build under the bench lock, then run in the time left
    timeout "$limit" "$@" UNIT_STEP=build > "$log" 2>&1
    rc=$?
    give_bench
    if [[ $rc -eq 0 ]]; then
      left=$(( limit - ($(date +%s) - start) ))
      timeout $(( left > 1 ? left : 1 )) "$@" UNIT_STEP=run >> "$log" 2>&1
      rc=$?
    fi
  else
    timeout "$limit" "$@" > "$log" 2>&1
    rc=$?
  fi
  verdict=$(grep -E "^TEST (PASSED|FAILED)" "$log" | tail -1)
  if [[ $rc -eq 0 && $verdict == "TEST PASSED"* ]]; then
    note=PASS
  else
    [[ $rc -eq 124 ]] && echo "TIMEOUT after ${limit}s" >> "$log"
    if [[ $xfail -eq 1 ]]; then note=KNOWN; else note=FAIL; fi
    [[ -n $coverage ]] && mv -f "$coverage/$id.dat" "$coverage/$id.dat.failed" 2> /dev/null
  fi
  echo "$note" > "$build/logs/$id.verdict"
  times > "$results/$index.times"
  printf '%s %s %s %s %s\n' "$note" "$id" $(( $(date +%s) - start )) \
    "$(cpu_seconds "$results/$index.times")" \
    "$(grep -E '^TEST FAILED|Error|error|TIMEOUT' "$log" | head -1)" > "$results/$index"
}

# One top-level build: its exit code and CPU seconds go to build-TOP
build_top() {
  local top=$1 start rc
  start=$(date +%s)
  CTM_BUILD_ONLY=1 JOBS=$build_jobs BUILD_TOP=$build/top dv/top/run.sh "$top" build \
    > "$build/logs/build-top-$top.log" 2>&1
  rc=$?
  times > "$results/build-$top.times"
  echo "$rc $(( $(date +%s) - start )) $(cpu_seconds "$results/build-$top.times")" \
    > "$results/build-$top.tmp"
  mv "$results/build-$top.tmp" "$results/build-$top"
}

if [[ -n $coverage ]]; then
  export CTM_COVERAGE=1
  mkdir -p "$coverage"
fi

# -----------------------------------------------------------------------------
# List
# -----------------------------------------------------------------------------
ids=()
kinds=()
benches=()
tops=()
xfails=()
unit_args=()
cmds=()
declare -A top_builds=()
declare -A id_seen=()
parse_errors=0
index=0
while read -r kind a b c d rest; do
  [[ -z "${kind:-}" || $kind == \#* ]] && continue
  xfail=0
  top=""
  case $kind in
    unit)
      id="unit-$a"
      plusargs=""
      for word in ${b:-} ${c:-} ${d:-} ${rest:-}; do
        if [[ $word == xfail ]]; then
          xfail=1
        else
          plusargs+=" $word"
        fi
      done
      cmd="make --no-print-directory unit T=$a BUILD=$build JOBS=$unit_jobs"
      bench=$a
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
      top=$a
      bench=""
      top_builds[$a]=1
      cmd="env BUILD_TOP=$build/top dv/top/run.sh $a $b $c$plusargs"
      plusargs=""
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
  benches[index]=$bench
  tops[index]=$top
  xfails[index]=$xfail
  unit_args[index]=${plusargs# }
  cmds[index]=$cmd
  index=$((index + 1))
done < "$list"
count=$index

# -----------------------------------------------------------------------------
# Builds first, then tests in list order as they become ready
# -----------------------------------------------------------------------------
# A top-level build holds one slot, although its compile uses $build_jobs.
start_all=$(date +%s)
for top in "${!top_builds[@]}"; do
  build_top "$top" &
done

started=()
remaining=$count

# First test in list order that can start now, or -1, and whether one waits
# for its build
pick() {
  local i note top
  picked=-1
  waiting=0
  for ((i = 0; i < count; i++)); do
    [[ -n ${started[i]:-} ]] && continue
    top=${tops[i]}
    if [[ -n $top ]]; then
      if [[ ! -f $results/build-$top ]]; then
        waiting=1
        continue
      fi
      if [[ $(cut -d' ' -f1 "$results/build-$top") -ne 0 ]]; then
        note=FAIL
        [[ ${xfails[i]} -eq 1 ]] && note=KNOWN
        printf '%s %s 0 0 %s\n' "$note" "${ids[i]}" "build failed" > "$results/$i"
        started[i]=1
        remaining=$((remaining - 1))
        continue
      fi
    fi
    picked=$i
    return
  done
}

while [[ $remaining -gt 0 ]]; do
  while [[ $(jobs -rp | wc -l) -ge $slots ]]; do
    wait -n
  done
  pick
  if [[ $picked -ge 0 ]]; then
    # Rank high picks again after the wait, because a build may end during it
    if [[ -n $pool && $rank == low ]]; then
      [[ -n ${benches[picked]} ]] && take_bench "${benches[picked]}"
      take_slot
    elif [[ -n $pool ]]; then
      take_slot
      pick
    fi
  fi
  if [[ $picked -ge 0 ]]; then
    # shellcheck disable=SC2086
    run_one "$picked" "${ids[picked]}" "${xfails[picked]}" "${unit_args[picked]}" ${cmds[picked]} &
    give_slot
    give_bench
    started[picked]=1
    remaining=$((remaining - 1))
  else
    give_slot
    give_bench
    if [[ $waiting -eq 1 ]]; then
      wait -n
      # A build that ended without its result counts as failed
      if [[ -z $(jobs -rp) ]]; then
        for top in "${!top_builds[@]}"; do
          [[ -f $results/build-$top ]] || echo "1 0 0" > "$results/build-$top"
        done
      fi
    fi
  fi
done
wait

# -----------------------------------------------------------------------------
# Results in list order
# -----------------------------------------------------------------------------
for top in "${!top_builds[@]}"; do
  read -r rc seconds cpu < "$results/build-$top"
  if [[ $rc -eq 0 ]]; then
    printf 'BUILD %-40s %5ss %6s cpu\n' "top-$top" "$seconds" "$cpu"
  else
    echo "top-level build $top failed, see $build/logs/build-top-$top.log"
  fi
done

passed=0
failed=$parse_errors
known=0
cpu_total=0
for ((i = 0; i < count; i++)); do
  if [[ ! -f $results/$i ]]; then
    printf 'FAIL  %-40s %5ss %6s cpu  %s\n' "${ids[i]}" 0 0 "no result"
    failed=$((failed + 1))
    continue
  fi
  read -r note id seconds cpu detail < "$results/$i"
  cpu_total=$((cpu_total + cpu))
  case $note in
    PASS)
      printf 'PASS  %-40s %5ss %6s cpu\n' "$id" "$seconds" "$cpu"
      passed=$((passed + 1))
      ;;
    KNOWN)
      printf 'KNOWN %-40s %5ss %6s cpu  (listed in known issues)\n' "$id" "$seconds" "$cpu"
      known=$((known + 1))
      ;;
    *)
      printf 'FAIL  %-40s %5ss %6s cpu  %s\n' "$id" "$seconds" "$cpu" "$detail"
      failed=$((failed + 1))
      ;;
  esac
done

echo "tests: $count in $(( $(date +%s) - start_all )) s, $cpu_total CPU seconds without the top-level builds"
[[ $known -gt 0 ]] && echo "$known known-issue tests failed as listed"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 && $passed -gt 0 ]]
