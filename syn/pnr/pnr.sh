#!/usr/bin/env bash
# ============================================================================
# pnr.sh : Place and route units of build 1 side by side
# ============================================================================
# usage: syn/pnr/pnr.sh BUILD_DIR UNIT...
set -uo pipefail
out=$1
shift
units=("$@")
root=$(pwd)

(( ${#units[@]} )) || { echo "pnr: no unit named"; exit 1; }
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] \
  || { echo "pnr: FLOW_HOME does not hold OpenROAD-flow-scripts"; exit 1; }
for tool in yosys openroad timeout /usr/bin/time; do
  command -v "$tool" > /dev/null || { echo "pnr: $tool not found"; exit 1; }
done

# Each unit's flow runs on PNR_CORES cores, and as many run at once as the
# cores allow while their memory limits fit PNR_TOTAL_GB. A unit that runs
# past the wall-time limit is stopped and reported at the stage it reached,
# which fails the target. Every process of a unit's run has its address space
# held to the unit's limit (PNR_MEM_GB_<unit> in the config, else
# PNR_MEM_GB), which is never below its resident size, so a step that would
# need more fails there and fails the unit.
cores=${PNR_CORES:-2}
limit=${PNR_LIMIT:-12600}
mem_default=${PNR_MEM_GB:-10}
jobs=${PNR_JOBS:-$(( $(nproc) / cores ))}
(( jobs >= 1 )) || jobs=1
total_gb=${PNR_TOTAL_GB:-$(( $(awk '/^MemTotal:/ {print int($2 / 1048576)}' /proc/meminfo) - 4 ))}
export TMPDIR=/tmp

flow() {
  local unit=$1
  shift
  make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/pnr/config.mk" \
    PNR_TOP="$unit" PNR_ROOT="$root" WORK_HOME="$out/$unit" NUM_CORES="$cores" "$@"
}

# Key of a summary line, the value after it
field() {
  awk -v key="$2" 'index($0, key "  ") == 1 {v = substr($0, length(key) + 1); sub(/^ +/, "", v); print v}' "$1"
}

# Last stage log the flow wrote, which names the stage a stopped run reached.
# The folder is listed rather than globbed, because a stopped step renames
# its log while the flow winds down.
stage_of() {
  local logs=$out/$1/logs/asap7/$1/base
  ls "$logs" 2> /dev/null | grep -E '^[0-6]_.*\.log$' | sed 's/\(\.tmp\)\?\.log$//' | sort -uV | tail -1
}

# Wall seconds summed and the largest peak memory in MB over the flow's steps.
# A step log without its time line leaves the pair empty.
steps_of() {
  local logs=$out/$1/logs/asap7/$1/base
  ls "$logs"/[1-6]_*.log 2> /dev/null | grep -v '\.tmp\.log$' | xargs -r awk '
    FNR == 1 {files++}
    /^Elapsed time: .* Peak memory: [0-9]+KB/ {
      split($3, part, "[")
      n = split(part[1], t, ":"); s = 0
      for (i = 1; i <= n; i++) s = s * 60 + t[i]
      wall += s; timed++
      kb = $0; sub(/.*Peak memory: /, "", kb); sub(/KB.*/, "", kb)
      if (kb + 0 > peak) peak = kb + 0
    }
    END {if (files && timed == files) printf "%d %d\n", wall, peak / 1024}'
}

# usage: limited PEAK_FILE COMMAND..., the largest resident size in kB to PEAK_FILE
limited() {
  local peak=$1
  shift
  (
    ulimit -v $((mem_gb * 1024 * 1024))
    exec /usr/bin/time -f '%M' -o "$peak" "$@"
  )
}

# Largest resident size in MB of a run, or ? when it was not recorded
peak_of() {
  local kb
  kb=$(tail -n 1 "$1" 2> /dev/null)
  [[ $kb =~ ^[0-9]+$ ]] && echo $((kb / 1024)) || echo "?"
}

# A step that failed for want of memory
out_of_memory() {
  grep -qiE 'bad_alloc|cannot allocate memory|out of memory|memory exhausted' "$dir/flow.log" "$logs"/*.log \
    2> /dev/null
}

number='^-?[0-9]+(\.[0-9]+)?$'

# usage: finish VERDICT ROW, from within run_unit
finish() {
  echo "$2" > "$dir/row"
  echo "$1" > "$dir/verdict"
}

# One unit's flow, check and figures. The verdict and the report row are
# left in the unit's folder.
run_unit() {
  local unit=$1 mem_gb=$2
  local dir=$out/$1
  local logs=$dir/logs/asap7/$unit/base
  local reports=$dir/reports/asap7/$unit/base
  mkdir -p "$dir"
  rm -f "$dir/verdict" "$dir/row"
  echo "pnr: $unit started $(date -u +%H:%M), log in $dir/flow.log"

  # Slang ignores a top parameter that the module lacks, so each one named in
  # the config must be declared by the module
  params=$(flow "$unit" print-VERILOG_TOP_PARAMS 2> /dev/null | sed -n 's/^VERILOG_TOP_PARAMS: //p')
  source=$(cd "$root" && grep -lE "^module $unit( |\$|#|\()" $(cat rtl/dpf.f))
  read -ra words <<< "$params"
  missing=()
  [ -n "$source" ] && (( ${#words[@]} )) || missing+=("module or parameters")
  for (( i = 0; i < ${#words[@]}; i += 2 )); do
    grep -qE "^ *parameter +.*\b${words[i]} *=" "$root/$source" 2> /dev/null || missing+=("${words[i]}")
  done
  if (( ${#missing[@]} )); then
    echo "pnr: $unit does not declare ${missing[*]}"
    finish fail "$(printf '%-18s parameters not declared' "$unit")"
    return
  fi

  # Lowered configuration fields, written as the package the config reads
  cfg=$(flow "$unit" print-PNR_CFG 2> /dev/null | sed -n 's/^PNR_CFG: //p')
  if [ -n "$cfg" ] && ! "$root/syn/unit_cfg.sh" $cfg > "$dir/dpf_unit_cfg_pkg.sv"; then
    echo "pnr: the configuration fields of $unit are unreadable"
    finish fail "$(printf '%-18s configuration fields unreadable' "$unit")"
    return
  fi

  # ----------------------------------------------------------------------------
  # Flow to the final report, then the figures of both corners
  # ----------------------------------------------------------------------------

  rc=0
  limited "$dir/flow.peak" timeout "$limit" bash -c "$(declare -f flow); out=$out root=$root cores=$cores; flow $unit" \
    > "$dir/flow.log" 2>&1 || rc=$?
  stage=$(stage_of "$unit")
  peak=$(peak_of "$dir/flow.peak")
  echo "pnr: $unit peak memory $peak MB of $((mem_gb * 1024)) MB"
  if (( rc == 124 )); then
    echo "pnr: $unit stopped at the limit of $limit s in ${stage:-1_synth}"
    finish fail "$(printf '%-18s stopped at %s s in %s, %s MB peak' "$unit" "$limit" "${stage:-1_synth}" "$peak")"
    return
  elif (( rc )) && out_of_memory; then
    echo "pnr: $unit stopped at the memory limit of $mem_gb GB in ${stage:-1_synth}, see $dir/flow.log"
    finish fail "$(printf '%-18s stopped at %s GB in %s, %s MB peak' "$unit" "$mem_gb" "${stage:-1_synth}" "$peak")"
    return
  elif (( rc )); then
    echo "pnr: $unit failed in ${stage:-1_synth}, see $dir/flow.log"
    finish fail "$(printf '%-18s failed in %s, %s MB peak' "$unit" "${stage:-1_synth}" "$peak")"
    return
  fi

  rm -f "$reports/dpf_summary.txt"
  limited "$dir/check.peak" bash -c "$(declare -f flow); out=$out root=$root cores=$cores; \
    flow $unit run RUN_SCRIPT=$root/syn/pnr/check.tcl RUN_LOG_NAME_STEM=7_dpf_check" > "$dir/check.log" 2>&1
  summary=$reports/dpf_summary.txt
  if [ ! -s "$summary" ] || grep -q '^\[ERROR\|^Error' "$logs/7_dpf_check.log"; then
    echo "pnr: the check of $unit failed, see $logs/7_dpf_check.log"
    finish fail "$(printf '%-18s check failed' "$unit")"
    return
  fi

  # ----------------------------------------------------------------------------
  # Figures and verdict
  # ----------------------------------------------------------------------------

  # Run time and peak memory from the step logs, which stay with the results
  # when the flow had nothing left to do
  read -r wall peak < <(steps_of "$unit")

  # Router violations, from the last count the detailed router printed
  drc=$(grep -h 'Number of violations =' "$logs/5_2_route.log" 2> /dev/null | tail -1 | sed 's/.*= *//; s/\.$//')
  keys=("Cells" "Cell area/um2" "Macros" "Macro area/um2" "Routed nets" "Unrouted nets"
        "WC setup slack/ps" "WC setup TNS/ps" "WC hold slack/ps" "WC hold TNS/ps"
        "BC setup slack/ps" "BC setup TNS/ps" "BC hold slack/ps" "BC hold TNS/ps")
  declare -A value=()
  bad=()
  for key in "${keys[@]}"; do
    value[$key]=$(field "$summary" "$key")
    [[ ${value[$key]} =~ $number ]] || bad+=("$key '${value[$key]}' unparsed")
  done
  [[ $drc =~ ^[0-9]+$ ]] || bad+=("router violations '$drc' unparsed")
  [[ $wall =~ ^[0-9]+$ && $peak =~ ^[0-9]+$ ]] || bad+=("run time or peak memory unparsed")
  if (( ${#bad[@]} == 0 )); then
    unrouted=${value[Unrouted nets]}
    (( unrouted == 0 )) || bad+=("$unrouted unrouted nets")
    (( drc == 0 )) || bad+=("$drc router violations")
    for key in "WC setup slack/ps" "WC hold slack/ps" "BC setup slack/ps" "BC hold slack/ps"; do
      awk -v s="${value[$key]}" 'BEGIN {exit !(s < 0)}' && bad+=("$key ${value[$key]}")
    done
  fi

  row=$(printf '%-18s %7s %9.0f %6s %8s %5s %8s %9s %8s %9s %8s %9s %8s %9s %7s %7s' \
    "$unit" "${value[Cells]}" "$(awk -v a="${value[Cell area/um2]}" -v b="${value[Macro area/um2]}" 'BEGIN {print a + b}')" \
    "${value[Macros]}" "${value[Routed nets]}" "$drc" \
    "${value[WC setup slack/ps]}" "${value[WC setup TNS/ps]}" "${value[WC hold slack/ps]}" "${value[WC hold TNS/ps]}" \
    "${value[BC setup slack/ps]}" "${value[BC setup TNS/ps]}" "${value[BC hold slack/ps]}" "${value[BC hold TNS/ps]}" \
    "$wall" "$peak")
  if (( ${#bad[@]} )); then
    printf 'pnr: %s fails: %s\n' "$unit" "$(IFS=,; echo "${bad[*]}" | sed 's/,/, /g')"
    finish fail "$row"
  else
    echo "pnr: $unit routed and timed clean"
    finish pass "$row"
  fi
}

# ----------------------------------------------------------------------------
# Units side by side, in the order given, within the cores and memory
# ----------------------------------------------------------------------------

# Memory limit of a unit in GB
mem_of() {
  local gb
  gb=$(flow "$1" print-PNR_MEM_GB_$1 2> /dev/null | sed -n "s/^PNR_MEM_GB_$1: //p")
  [[ $gb =~ ^[0-9]+$ ]] && echo "$gb" || echo "$mem_default"
}

echo "pnr: ${#units[@]} units, up to $jobs at once on $cores cores each within $total_gb GB"
declare -A running=()
used=0
for unit in "${units[@]}"; do
  need=$(mem_of "$unit")
  # A unit whose limit exceeds the budget alone runs by itself
  while (( ${#running[@]} )) && { (( ${#running[@]} >= jobs )) || (( used + need > total_gb )); }; do
    wait -n
    for pid in "${!running[@]}"; do
      kill -0 "$pid" 2> /dev/null && continue
      (( used -= ${running[$pid]} ))
      unset "running[$pid]"
    done
  done
  run_unit "$unit" "$need" &
  running[$!]=$need
  (( used += need ))
done
wait

rows=()
failed=()
for unit in "${units[@]}"; do
  verdict=$(cat "$out/$unit/verdict" 2> /dev/null)
  row=$(cat "$out/$unit/row" 2> /dev/null)
  [ -n "$row" ] || row=$(printf '%-18s no verdict' "$unit")
  rows+=("$row")
  [ "$verdict" = pass ] || failed+=("$unit")
done

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

{
  echo "Build 1 units and sub-units, each placed and routed alone, slacks and TNS in ps, area in um2"
  echo "Area is that of the cells and macros. Time is the wall seconds of the flow's steps summed,"
  echo "memory the peak of the largest step in MB."
  echo
  printf '%-18s %7s %9s %6s %8s %5s %8s %9s %8s %9s %8s %9s %8s %9s %7s %7s\n' \
    Unit Cells Area Macros Routed DRC "WC setup" "WC TNS" "WC hold" "WC TNS" \
    "BC setup" "BC TNS" "BC hold" "BC TNS" Time Memory
  printf '%s\n' "${rows[@]}"
} > "$out/report.txt"
cat "$out/report.txt"

(( ${#failed[@]} == 0 )) || { echo "pnr: ${failed[*]} failed"; exit 1; }
echo "pnr: every unit routed with no violation and no negative slack"
