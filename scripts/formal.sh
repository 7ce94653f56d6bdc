#!/usr/bin/env bash
# =============================================================================
# formal.sh : run every formal proof and harness simulation, count the results
# =============================================================================
# A proof passes only on sby status PASS; FAIL, UNKNOWN, ERROR and a timeout
# are failures. Set FORMAL_ONLY to a name pattern to run a subset, and
# FORMAL_RTL to read the RTL from another tree.
set -uo pipefail
cd "$(dirname "$0")/.."
root=$PWD
build=${BUILD_FORMAL:-$root/build_formal}
limit=${FORMAL_TIMEOUT:-3600}
only=${FORMAL_ONLY:-}
rtl=${FORMAL_RTL:-$root/rtl}
verilator=${VERILATOR:-verilator}

# -----------------------------------------------------------------------------
# Source tree with the generated small packages
# -----------------------------------------------------------------------------
# The proofs read ctm_pkg and ctm_bufm_pkg with the constants of
# formal/sizes.txt replaced. The copies are made here from the real packages
# so that they never drift. A constant not found exactly once fails the run.
tree=$build/tree
rm -rf "$tree"
mkdir -p "$tree/formal/gen" "$build/logs"
cp -r "$root/formal/." "$tree/formal/"
ln -s "$rtl" "$tree/rtl"
ln -s "$root/lint" "$tree/lint"

while read -r file name value; do
  [[ -z ${file:-} || $file == \#* ]] && continue
  src=$rtl/${file#rtl/}
  out=$tree/formal/gen/$(basename "$src" .sv)_formal.sv
  [[ -f $out ]] || cp "$src" "$out"
  pattern="^( *localparam int unsigned $name +=) *[0-9]+;"
  if [[ $(grep -cE "$pattern" "$out") -ne 1 ]]; then
    echo "formal: $name not found once in $file"
    echo "0 passed, 1 failed"
    exit 1
  fi
  sed -i -E "s/$pattern/\\1 $value;/" "$out"
done < "$root/formal/sizes.txt"

jobs_max=${FORMAL_JOBS:-$(( $(nproc) > 1 ? $(nproc) / 2 : 1 ))}
results=$build/results
rm -rf "$results"
mkdir -p "$results"
declare -a order=()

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
      if (line ~ /^[~A-Za-z0-9_]+:/) {
        tag = line
        sub(/:.*/, "", tag)
        sub(/^[^:]*:[ ]*/, "", line)
        if (tag ~ /^~/) { if (substr(tag, 2) == task) next }
        else if (tag != task) next
      }
      n = split(line, word, " ")
      if (key == "") { print line; exit }
      if (word[1] == key) { print word[2]; exit }
    }' "$file"
}

sby_tasks() {
  awk '/^\[/ { inside = ($0 == "[tasks]"); next } inside && NF > 0 && !/^#/ { print $1 }' "$1"
}

# Expected seconds of one task, from a line "# expect TASK SECONDS" ("-" for a
# file without tasks), 0 when not given
sby_expect() {
  awk -v task="${2:--}" '$1 == "#" && $2 == "expect" && $3 == task { print $4 + 0; exit }' "$1"
}

# -----------------------------------------------------------------------------
# One proof task: sby status PASS only
# -----------------------------------------------------------------------------
run_proof() {
  local id=$1 file=$2 task=$3 mode=$4 depth=$5 engine=$6
  local dir=$build/$id start rc status seconds solver
  start=$(date +%s)

  # An engine's solver that is not installed fails the run by name
  solver=${engine#smtbmc }
  [[ $solver == yices ]] && solver=yices-smt2
  if [[ $engine == smtbmc* ]] && ! command -v "$solver" > /dev/null; then
    printf '%-26s %-8s solver %s not found\n' "$id" "ERROR" "$solver" > "$results/$id"
    return
  fi
  (cd "$(dirname "$file")" && timeout "$limit" sby -f -d "$dir" "$(basename "$file")" $task) \
    > "$build/logs/$id.log" 2>&1
  rc=$?
  seconds=$(( $(date +%s) - start ))
  status=$(awk '{print $1; exit}' "$dir/status" 2>/dev/null)
  [[ $rc -eq 124 ]] && status=TIMEOUT
  [[ -z $status ]] && status=ERROR
  printf '%-26s %-8s engine=%-16s mode=%-6s depth=%-10s %6ss\n' \
    "$id" "$status" "${engine// /_}" "$mode" "$depth" "$seconds" > "$results/$id"
  if [[ $status != PASS ]]; then
    grep -E "failed assertion|unreached cover|ERROR" "$build/logs/$id.log" | head -5 \
      >> "$results/$id"
  fi
}

# -----------------------------------------------------------------------------
# One harness simulation: the same properties in Verilator, random stimulus
# -----------------------------------------------------------------------------
run_sim() {
  local id=$1 dir=$2 top=$3
  local mdir=$build/$id log=$build/logs/$id.log start verdict status seconds
  start=$(date +%s)
  mkdir -p "$mdir"
  (cd "$dir" && "$verilator" --binary --assert --timing -j 2 -Wno-fatal -Wno-lint \
     -Wno-style --x-assign unique --x-initial unique -O2 -CFLAGS -O1 \
     "$root/lint/verilator.vlt" --Mdir "$mdir" --top-module "$top" -F sim.f -o sim) \
    > "$log" 2>&1 &&
    timeout "$limit" "$mdir/sim" +verilator+rand+reset+2 +verilator+seed+1 >> "$log" 2>&1
  verdict=$(grep -E "^TEST (PASSED|FAILED)" "$log" | tail -1)
  seconds=$(( $(date +%s) - start ))
  status=FAIL
  if [[ $verdict == "TEST PASSED"* ]] && ! grep -q "Assertion failed" "$log"; then
    status=PASS
  fi
  printf '%-26s %-8s engine=%-16s mode=%-6s depth=%-10s %6ss\n' \
    "$id" "$status" "verilator" "sim" "random" "$seconds" > "$results/$id"
  if [[ $status != PASS ]]; then
    grep -E "Assertion failed|TEST FAILED|%Error" "$log" | head -5 >> "$results/$id"
  fi
}

throttle() {
  while (( $(jobs -rp | wc -l) >= jobs_max )); do
    wait -n
  done
}

# -----------------------------------------------------------------------------
# Launch, longest first
# -----------------------------------------------------------------------------
# Runs start in the order of their expected seconds, longest first, so that a
# long proof never starts last. Each .sby file gives them per task, and a
# harness simulation counts 60 s. The report keeps this order.
declare -a queue=()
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
    expect=$(sby_expect "$file" "$task")
    queue+=("$(printf '%06d' $((999999 - ${expect:-0}))) proof $id $file $task|$mode|$depth|$engine")
  done
done < <(find "$tree/formal" -name '*.sby' | sort)

while IFS= read -r list; do
  dir=$(dirname "$list")
  tb=$(find "$dir" -maxdepth 1 -name 'tb_*.sv' | head -1)
  [[ -z $tb ]] && continue
  id=sim_$(basename "$dir")
  [[ -n $only && $id != *$only* ]] && continue
  queue+=("$(printf '%06d' $((999999 - 60))) sim $id $dir $(basename "$tb" .sv)")
done < <(find "$tree/formal" -name 'sim.f' | sort)

while read -r _ kind id where rest; do
  [[ -z ${id:-} ]] && continue
  order+=("$id")
  throttle
  if [[ $kind == sim ]]; then
    run_sim "$id" "$where" "$rest" &
  else
    IFS='|' read -r task mode depth engine <<< "$rest"
    if [[ $mode == prove ]]; then
      [[ $engine == abc\ pdr ]] && depth=unbounded || depth="k=$depth"
    fi
    run_proof "$id" "$where" "$task" "$mode" "$depth" "$engine" &
  fi
done < <(printf '%s\n' "${queue[@]}" | sort -s -k1,1)

wait

# -----------------------------------------------------------------------------
# Report in launch order
# -----------------------------------------------------------------------------
passed=0
failed=0
for id in "${order[@]}"; do
  if [[ -f $results/$id ]]; then
    cat "$results/$id"
  else
    printf '%-26s %-8s\n' "$id" "ERROR"
  fi
  if [[ -f $results/$id ]] && awk 'NR == 1 { exit ($2 == "PASS") ? 0 : 1 }' "$results/$id"; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
  fi
done

# A selection that runs nothing is a failure, never a pass
if [[ ${#order[@]} -eq 0 ]]; then
  echo "formal: no run matches '${only}'"
  failed=1
fi

echo "${passed} passed, ${failed} failed"
[[ $failed -eq 0 ]]
