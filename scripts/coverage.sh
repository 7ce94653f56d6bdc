#!/usr/bin/env bash
# =============================================================================
# coverage.sh : line, branch and cover point coverage of the RTL
# =============================================================================
# Builds the unit testbenches of dv/tests.list and the build S top level with
# Verilator line and user coverage, runs the unit tests and the top-level tests
# of dv/coverage/top.list, merges the data and reports against the 90 % target.
set -uo pipefail
cd "$(dirname "$0")/.."
root=$PWD
out=${BUILD:-$root/build}/coverage
jobs=${JOBS:-4}
limit=${TEST_TIMEOUT:-1200}
read -ra top_wrap <<< "${TOP_WRAP:-}"
tests=dv/tests.list
top_list=dv/coverage/top.list
exclusions=dv/coverage/exclusions.txt

# RESUME=1 keeps the data of tests that passed on the current build
if [[ -z ${RESUME:-} ]]; then
  rm -rf "$out/dat" "$out/logs"
fi
rm -rf "$out/annotated"
mkdir -p "$out/dat" "$out/logs"

cov_flags=(--binary --assert --timing -Wno-fatal -Wno-lint -Wno-style
           --x-assign unique --x-initial unique -O2 --coverage-line --coverage-user
           -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_GLOBAL=-O1 -MAKEFLAGS OPT_SLOW=-O0 -j "$jobs"
           -I"$root/rtl/common" "$root/lint/verilator.vlt")

failed=0

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------
# Cold code is compiled at -O0 because the coverage set-up function of the top
# level holds some 30,000 calls, which takes gcc -O1 beyond twenty minutes.
build() {
  local name=$1 wrap=$2
  shift 2
  mkdir -p "$out/$name"
  if [[ -x $out/$name/sim ]] && [[ -z $(find rtl dv lint -newer "$out/$name/sim" \
      \( -name '*.sv*' -o -name '*.f' -o -name '*.vlt' \) -print -quit) ]]; then
    return 0
  fi
  # shellcheck disable=SC2086
  if ! $wrap verilator "${cov_flags[@]}" --Mdir "$out/$name" -o sim "$@" > "$out/$name/build.log" 2>&1; then
    echo "BUILD FAIL $name"
    tail -20 "$out/$name/build.log"
    return 1
  fi
}

units=$(awk '$1 == "unit" && $NF != "xfail" { print $2 }' "$tests")
for unit in $units; do
  build "unit/$unit" "" --top-module "tb_$unit" -F "dv/unit/$unit/tb.f" || failed=$((failed + 1))
done

dv=$root/dv/top
build top/S "${top_wrap[*]}" -DTOP_S --timescale 1ps/1ps --top-module tb_top -I"$dv" -F "$root/rtl/ctm_s.f" \
  "$dv/ctm_tb_pkg.sv" "$dv/ctm_tb_src.sv" "$dv/ctm_tb_sink.sv" \
  "$dv/ctm_tb_axi_mem.sv" "$dv/ctm_tb_axi_check.sv" "$dv/tb_top.sv" || failed=$((failed + 1))

# -----------------------------------------------------------------------------
# Runs, at most $jobs at a time
# -----------------------------------------------------------------------------
# TOP_WRAP is a command prefix for the top-level build and runs, such as a
# lock that limits how many large simulations share the machine.
run_one() {
  local id=$1 sim=$2 wrap=()
  shift 2
  [[ $id == top-* ]] && wrap=("${top_wrap[@]}")
  local log=$out/logs/$id.log
  if [[ ! -x $sim ]]; then
    echo "FAIL  $id (not built)"
    return 1
  fi
  "${wrap[@]}" timeout "$limit" "$sim" +verilator+rand+reset+2 \
    +verilator+coverage+file+"$out/dat/$id.dat" "$@" > "$log" 2>&1
  local rc=$?
  if [[ $rc -eq 0 ]] && grep -E "^TEST (PASSED|FAILED)" "$log" | tail -1 | grep -q "^TEST PASSED"; then
    echo "PASS  $id"
    return 0
  fi
  echo "FAIL  $id (rc $rc, $(grep -E '^TEST FAILED|Error|TIMEOUT' "$log" | head -1))"
  mv "$out/dat/$id.dat" "$out/dat/$id.dat.failed" 2> /dev/null
  return 1
}

declare -a ids=()
declare -a cmds=()
for unit in $units; do
  ids+=("unit-$unit")
  cmds+=("$out/unit/$unit/sim +verilator+seed+1")
done
while read -r kind config test seed args; do
  [[ -z ${kind:-} || $kind == \#* ]] && continue
  ids+=("top-$config-$test-$seed")
  cmds+=("$out/top/$config/sim +verilator+seed+$seed +test=$test ${args:-}")
done < "$top_list"

for index in "${!ids[@]}"; do
  id=${ids[$index]}
  sim=${cmds[$index]%% *}
  if [[ -n ${RESUME:-} && $out/dat/$id.dat -nt $sim ]] && grep -q "^PASS" "$out/logs/$id.verdict" 2> /dev/null; then
    continue
  fi
  while [[ $(jobs -rp | wc -l) -ge $jobs ]]; do
    wait -n
  done
  # shellcheck disable=SC2086
  run_one "${ids[$index]}" ${cmds[$index]} > "$out/logs/${ids[$index]}.verdict" &
done
wait
for id in "${ids[@]}"; do
  cat "$out/logs/$id.verdict"
  grep -q "^PASS" "$out/logs/$id.verdict" || failed=$((failed + 1))
done

# -----------------------------------------------------------------------------
# Merge, annotate, report
# -----------------------------------------------------------------------------
shopt -s nullglob
dats=("$out"/dat/*.dat)
if [[ ${#dats[@]} -eq 0 ]]; then
  echo "coverage: no data"
  exit 1
fi
verilator_coverage --write "$out/merged.dat" "${dats[@]}" > "$out/logs/merge.log" 2>&1 || {
  cat "$out/logs/merge.log"
  exit 1
}
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" \
  > "$out/logs/annotate.log" 2>&1

python3 dv/coverage/summarize.py --root "$root" --data "$out/merged.dat" \
  --exclusions "$exclusions" --required dv/coverage/required.txt --logs "$out/logs" --target 90 \
  --missed "$out/missed.txt" | tee "$out/summary.txt"
status=${PIPESTATUS[0]}

if [[ $failed -gt 0 ]]; then
  echo "$failed builds or tests failed, their data is left out"
  exit 1
fi
exit "$status"
