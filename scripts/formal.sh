#!/usr/bin/env bash
# =============================================================================
# formal.sh : run every formal proof and harness simulation, count the results
# =============================================================================
# A proof passes only on sby status PASS; FAIL, UNKNOWN, ERROR and a timeout
# are failures. Set FORMAL_ONLY to a name pattern to run a subset.
set -uo pipefail
cd "$(dirname "$0")/.."
root=$PWD
build=${BUILD_FORMAL:-$root/build_formal}
limit=${FORMAL_TIMEOUT:-3600}
only=${FORMAL_ONLY:-}
verilator=${VERILATOR:-verilator}

# -----------------------------------------------------------------------------
# Source tree with the generated small package
# -----------------------------------------------------------------------------
# The proofs read ctm_pkg with four channels of two-bit number instead of
# sixteen. The copy is made here from the real package so that it never drifts.
tree=$build/tree
rm -rf "$tree"
mkdir -p "$tree/formal/gen" "$build/logs"
cp -r "$root/formal/." "$tree/formal/"
ln -s "$root/rtl" "$tree/rtl"
ln -s "$root/lint" "$tree/lint"

pkg_in=$root/rtl/pkg/ctm_pkg.sv
pkg_out=$tree/formal/gen/ctm_pkg_formal.sv
chan_line='localparam int unsigned NumChannels    = 16;'
width_line='localparam int unsigned ChanWidth      = 4;'
if [[ $(grep -cF "$chan_line" "$pkg_in") -ne 1 || $(grep -cF "$width_line" "$pkg_in") -ne 1 ]]; then
  echo "formal: channel constants not found once in $pkg_in"
  echo "0 passed, 1 failed"
  exit 1
fi
sed -e "s/$chan_line/localparam int unsigned NumChannels    = 4;/" \
    -e "s/$width_line/localparam int unsigned ChanWidth      = 2;/" "$pkg_in" > "$pkg_out"

passed=0
failed=0
declare -a failures=()

# -----------------------------------------------------------------------------
# Option of one task from an sby file: plain "key value" or "task: key value"
# -----------------------------------------------------------------------------
sby_field() {
  local file=$1 section=$2 task=$3 key=$4
  awk -v section="[$section]" -v task="$task" -v key="$key" '
    /^\[/ { inside = ($0 == section); next }
    !inside || /^#/ || NF == 0 { next }
    {
      line = $0
      if (line ~ /^[~A-Za-z0-9_ ]+:/) {
        split(line, part, ":")
        tag = part[1]
        sub(/^[^:]*:[ ]*/, "", line)
        if (tag ~ /^~/) { if (substr(tag, 2) == task) next }
        else if (tag != task) next
      }
      n = split(line, word, " ")
      if (key == "" ) { print line; exit }
      if (word[1] == key) { print word[2]; exit }
    }' "$file"
}

sby_tasks() {
  awk '/^\[/ { inside = ($0 == "[tasks]"); next } inside && NF > 0 && !/^#/ { print $1 }' "$1"
}

# -----------------------------------------------------------------------------
# Proofs
# -----------------------------------------------------------------------------
while IFS= read -r file; do
  name=$(basename "$file" .sby)
  mapfile -t tasks < <(sby_tasks "$file")
  [[ ${#tasks[@]} -eq 0 ]] && tasks=("")
  for task in "${tasks[@]}"; do
    id=$name${task:+_$task}
    [[ -n $only && $id != *$only* ]] && continue
    mode=$(sby_field "$file" options "$task" mode)
    depth=$(sby_field "$file" options "$task" depth)
    engine=$(sby_field "$file" engines "$task" "")
    [[ -z $depth ]] && depth=20
    [[ $mode == prove && $engine == abc\ pdr ]] && depth="unbounded"
    [[ $mode == prove && $engine != abc\ pdr ]] && depth="induction $depth"
    dir=$build/$id
    start=$(date +%s)
    (cd "$(dirname "$file")" && timeout "$limit" sby -f -d "$dir" "$(basename "$file")" $task) \
      > "$build/logs/$id.log" 2>&1
    rc=$?
    seconds=$(( $(date +%s) - start ))
    status=$(cat "$dir/status" 2>/dev/null | awk '{print $1}')
    [[ $rc -eq 124 ]] && status="TIMEOUT"
    [[ -z $status ]] && status="ERROR"
    printf '%-28s %-8s engine=%-18s mode=%-6s depth=%-12s %5ss\n' \
      "$id" "$status" "${engine// /_}" "$mode" "$depth" "$seconds"
    if [[ $status == PASS ]]; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
      failures+=("$id")
      grep -E "failed assertion|failed cover|Unreached cover|ERROR" "$build/logs/$id.log" | head -5
    fi
  done
done < <(find "$tree/formal" -name '*.sby' | sort)

# -----------------------------------------------------------------------------
# The same properties in Verilator under random stimulus
# -----------------------------------------------------------------------------
while IFS= read -r list; do
  dir=$(dirname "$list")
  name=$(basename "$dir")
  tb=$(find "$dir" -maxdepth 1 -name 'tb_*.sv' | head -1)
  [[ -z $tb ]] && continue
  top=$(basename "$tb" .sv)
  id=sim_$name
  [[ -n $only && $id != *$only* ]] && continue
  mdir=$build/$id
  start=$(date +%s)
  mkdir -p "$mdir"
  log=$build/logs/$id.log
  (cd "$dir" && "$verilator" --binary --assert --timing -j "$(nproc)" -Wno-fatal -Wno-lint \
     -Wno-style --x-assign unique --x-initial unique -O2 -CFLAGS -O1 \
     "$root/lint/verilator.vlt" --Mdir "$mdir" --top-module "$top" -F sim.f -o sim) \
    > "$log" 2>&1 &&
    timeout "$limit" "$mdir/sim" +verilator+rand+reset+2 +verilator+seed+1 >> "$log" 2>&1
  verdict=$(grep -E "^TEST (PASSED|FAILED)" "$log" | tail -1)
  seconds=$(( $(date +%s) - start ))
  if [[ $verdict == "TEST PASSED"* ]] && ! grep -q "Assertion failed" "$log"; then
    status=PASS
    passed=$((passed + 1))
  else
    status=FAIL
    failed=$((failed + 1))
    failures+=("$id")
    grep -E "Assertion failed|TEST FAILED|%Error" "$log" | head -5
  fi
  printf '%-28s %-8s engine=%-18s mode=%-6s depth=%-12s %5ss\n' \
    "$id" "$status" "verilator" "sim" "random" "$seconds"
done < <(find "$tree/formal" -name 'sim.f' | sort)

echo "${passed} passed, ${failed} failed"
[[ $failed -eq 0 ]]
