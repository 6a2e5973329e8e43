#!/usr/bin/env bash
# ============================================================================
# synth.sh : Synthesize the default build and time it as one block
# ============================================================================
# usage: syn/synth.sh BUILD_DIR [BUILD]
set -euo pipefail
out=$1
build=${2:-0}
root=$(pwd)

# Units synthesize with their default parameters, which are the default build's
[ "$build" = 0 ] || { echo "synth: only the default build is synthesized"; exit 1; }
[ -n "${FLOW_HOME:-}" ] && [ -d "$FLOW_HOME/platforms/asap7/lib/NLDM" ] \
  || { echo "synth: FLOW_HOME does not hold the ASAP7 platform"; exit 1; }
for tool in yosys sta openroad timeout /usr/bin/time; do
  command -v "$tool" > /dev/null || { echo "synth: $tool not found"; exit 1; }
done

# Unit, instances in the default build
units=(
  "dpf_str  1"
  "dpf_hwc  1"
  "dpf_idx  1"
  "dpf_pfq  1"
  "dpf_pbuf 16"
  "dpf_ifl  1"
  "dpf_mif  1"
  "dpf_csr  1"
  "dpf_rec  16"
  "dpf_thr  1"
)
unit_names=$(printf '%s\n' "${units[@]}" | awk '{print $1}' | tr '\n' ' ')

# Sub-unit, parent unit, instances in the parent
# Each is mapped and buffered once as a unit of its own at default parameters,
# which are those its parent passes, and linked under its parent before the
# parent is buffered. Mapping the index cache with one module per instance
# takes its eight arrays and four update queues through ABC separately, which
# ran past the processor time limit. The stream engine's per-core stages
# differ in their core number and are mapped per instance.
subunits=(
  "dpf_str_ctx   dpf_str 64"
  "dpf_idx_array dpf_idx 8"
  "dpf_idx_updq  dpf_idx 4"
)
subunit_names=$(printf '%s\n' "${subunits[@]}" | awk '{print $1}' | tr '\n' ' ')
export DPF_SUBUNITS=$(printf '%s\n' "${subunits[@]}" | awk '{print $1 ":" $2 ":" $3}' | tr '\n' ' ')

# Sub-units of a unit
children_of() {
  local entry
  for entry in $DPF_SUBUNITS; do
    [ "${entry#*:}" = "$1:${entry##*:}" ] && echo "${entry%%:*}"
  done
  return 0
}
export -f children_of

# Units named in SYNTH_SKIP are not mapped and stand as empty modules, which
# fails the target as a unit that does not map would
export SYNTH_SKIP=${SYNTH_SKIP:-}

# Units and sub-units named in SYNTH_REUSE keep the mapping and buffering of
# an earlier run in the same folder, which must have completed, so that one
# unit can be mapped again without the others. The report lists them.
export SYNTH_REUSE=${SYNTH_REUSE:-}

# A unit whose mapping runs past the limit holds logic too large for one cycle.
# The limit is on processor time, because this machine is shared and its wall
# time depends on the load, with a wall-time limit three times longer behind it.
export SYNTH_LIMIT=${SYNTH_LIMIT:-1800}
export SYNTH_WALL_LIMIT=${SYNTH_WALL_LIMIT:-$(( 3 * SYNTH_LIMIT ))}
# Three jobs at most, because the largest units take over 2 GB each
jobs=${JOBS:-$(nproc)}
(( jobs > 3 )) && jobs=3

export TMPDIR=/tmp
export DPF_ABC_SCRIPT=$FLOW_HOME/scripts/abc_area.script
export DPF_LCU_MAP=$FLOW_HOME/platforms/common/lcu_kogge_stone.v
export DPF_UNITS=$unit_names
platform=$FLOW_HOME/platforms/asap7
lib_dir=$platform/lib/NLDM
libs="$(ls "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS_nldm_*.lib* "$lib_dir"/fake*.lib | tr '\n' ' ')"
lefs="$platform/lef/asap7_tech_1x_201209.lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef"
lefs="$lefs $(ls "$platform"/lef/fake*.lef | tr '\n' ' ')"
files="$(sed "s|^|$root/|" rtl/dpf.f | tr '\n' ' ') $root/syn/dpf_build.sv"
if [ -n "$SYNTH_REUSE" ]; then
  for name in $SYNTH_REUSE; do
    [ "$(cat "$out/$name/status" 2>/dev/null)" = done ] && [ -e "$out/$name/finished" ] \
      && { [ "$name" = dpf_build ] || [ -s "$out/$name/buffered/alone/summary.txt" ]; } \
      && [ ! -e "$out/$name/buffered/status" ] \
      || { echo "synth: $name has no complete earlier run in $out to reuse"; exit 1; }
  done
  for dir in "$out"/*/; do
    name=$(basename "$dir")
    [[ " $SYNTH_REUSE " == *" $name "* ]] || rm -rf "$dir"
  done
  rm -f "$out/report.txt"
else
  rm -rf "$out"
fi
mkdir -p "$out"

# Port declarations of a module, one per line, sorted
ports_of() {
  awk -v module="$2" '
    /^module / {inside = ($2 == module || index($2, module "(") == 1)}
    inside && /^ *(input|output|inout) / {gsub(/[;,]/, ""); print $1, $2, $3}
    /^endmodule/ {inside = 0}' "$1" | sort
}
export -f ports_of

# One empty module per boxed unit, with the ports its parent connects
stubs_of() {
  awk '/^module / {
         name = $2; sub(/^\\/, "", name); unit = name; sub(/\$.*/, "", unit)
         skip = (unit in seen); seen[unit] = 1
         if (!skip) {sub(/^module [^ ]+ /, "module " unit " "); print}
         next
       }
       /^endmodule/ {if (!skip) print; skip = 0; next}
       !skip' "$1"
}
export -f stubs_of

# Wall time, processor time and peak memory of one step, from GNU time
resources() {
  awk -F': ' -v step="$2" '
    /Elapsed \(wall clock\)/ {n = split($2, t, ":"); s = 0; for (i = 1; i <= n; i++) s = s * 60 + t[i]}
    /User time|System time/ {cpu += $2}
    /Maximum resident set size/ {kb = $2}
    END {if (s == "" || kb == "") exit 1; printf "%-24s %9d %9d %9d\n", step, s, cpu, kb / 1024}' "$1"
}
export -f resources

# ----------------------------------------------------------------------------
# Buffering of each unit, and its timing alone against port budgets
# ----------------------------------------------------------------------------

# The resizer runs on each unit netlist once, because on the linked block of
# two million cells it takes hours. The timing of a unit alone is a diagnostic.
buffer_unit() {
  local unit=$1 dir=$out/$1/buffered netlists="" child
  mkdir -p "$dir/alone"
  for child in $(children_of "$unit"); do
    netlists="$netlists $out/$child/buffered/netlist.v"
  done
  netlists="$netlists $out/$unit/netlist.v"
  if ! DPF_TOP=$unit DPF_NETLIST=$netlists DPF_LEFS=$lefs DPF_LIBS=$libs \
       DPF_SDC=syn/dpf.sdc DPF_OUT=$dir /usr/bin/time -v -o "$dir/time.txt" \
       openroad -no_splash -exit syn/buffer.tcl > "$dir/openroad.log" 2>&1 \
     || grep -q "^\[ERROR" "$dir/openroad.log"; then
    echo "synth: buffering of $unit failed, see $dir/openroad.log"; return 1
  fi
  for report in netlist.v census.txt; do
    [ -s "$dir/$report" ] || { echo "synth: $dir/$report missing"; return 1; }
  done
  resources "$dir/time.txt" "buffer $unit" > "$dir/resources.txt"

  if ! DPF_TOP=$unit DPF_NETLIST=$dir/netlist.v DPF_LIBS=$libs DPF_SDC=syn/dpf.sdc \
       DPF_OUT=$dir/alone DPF_PATHS=20 /usr/bin/time -v -o "$dir/alone/time.txt" \
       sta -no_splash -exit syn/sta.tcl > "$dir/alone/sta.log" 2>&1 \
     || grep -q "^Error" "$dir/alone/sta.log"; then
    echo "synth: timing of $unit alone failed, see $dir/alone/sta.log"; return 1
  fi
  for report in summary paths units; do
    [ -s "$dir/alone/$report.txt" ] || { echo "synth: $dir/alone/$report.txt missing"; return 1; }
  done
  resources "$dir/alone/time.txt" "time $unit alone" > "$dir/alone/resources.txt"
  echo "synth: buffered and timed $unit alone"
}
export -f buffer_unit
export libs lefs

# ----------------------------------------------------------------------------
# Mapping of every unit with its hierarchy kept, then its buffering, and the
# mapping of the top level
# ----------------------------------------------------------------------------

map_one() {
  local name=$1 dir=$out/$1 rc=0
  mkdir -p "$dir"
  if [[ " $SYNTH_REUSE " == *" $name "* ]]; then
    echo "synth: map $name reused from the earlier run"
    return 0
  fi
  if [[ " $SYNTH_SKIP " == *" $name "* ]]; then
    echo "skipped by SYNTH_SKIP" > "$dir/status"
    printf '%-24s %9s %9s %9s\n' "map $name" - - - > "$dir/resources.txt"
    echo "synth: map $name skipped by SYNTH_SKIP"
    touch "$dir/finished"
    return 0
  fi
  (
    ulimit -t "$SYNTH_LIMIT"
    exec /usr/bin/time -v -o "$dir/time.txt" timeout "$SYNTH_WALL_LIMIT" \
      yosys -q -t -l "$dir/yosys.log" -c syn/synth.tcl -- "$name" "$dir" "$lib_dir" $files \
      > /dev/null 2>&1
  ) || rc=$?
  if (( rc == 0 )); then
    echo done > "$dir/status"
  elif grep -q "signal 24" "$dir/time.txt"; then
    echo "stopped at the processor time limit of $SYNTH_LIMIT s" > "$dir/status"
  elif (( rc == 124 )); then
    echo "stopped at the wall time limit of $SYNTH_WALL_LIMIT s" > "$dir/status"
  else
    echo "failed ($rc)" > "$dir/status"
  fi
  resources "$dir/time.txt" "map $name" > "$dir/resources.txt" || true

  # Cells by module type, every instance being a module of its own
  if [ -s "$dir/stat.txt" ]; then
    sed 's/^\[[0-9.]*\] //' "$dir/stat.txt" | awk -v unit="$name" '
      /^=== design hierarchy ===/ {exit}
      /^=== .* ===$/ {module = $2; type = module; sub(/\$.*/, "", type); if (type == unit) type = unit " (own logic)"; counted = 0}
      /^ +[0-9]+ +[0-9.Ee+-]+ cells$/ && !counted {cells[type] += $1; count[type]++; counted = 1}
      /Chip area for module/ {area[type] += $NF}
      END {for (t in cells) printf "%d\t%-36s %9d %10d %12.1f\n", cells[t], t, count[t], cells[t], area[t]}' \
      | sort -nr | cut -f2- | sed '1i Module                                Instances      Cells     Area/um2' \
      > "$dir/modules.txt"
  fi

  # Slowest passes, from the time stamps of the log
  awk '/^\[[0-9.]+\] [0-9]+(\.[0-9]+)*\. Executing / {
         t = substr($1, 2) + 0
         if (pass != "") printf "%9.1f  %s\n", t - start, pass
         start = t; pass = $2 " " $4
       }
       /^\[[0-9.]+\]/ {last = substr($1, 2) + 0}
       END {if (pass != "") printf "%9.1f  %s (last)\n", last - start, pass}' "$dir/yosys.log" \
    | sort -rn | head -15 > "$dir/passes.txt"
  echo "synth: map $name $(cat "$dir/status"), $(awk '{print $(NF-2) " s wall, " $(NF-1) " s processor"}' "$dir/resources.txt")"

  # A parent waits for its sub-units, which were started ahead of it
  local child
  for child in $(children_of "$name"); do
    while [ ! -e "$out/$child/finished" ]; do sleep 10; done
    if [ "$(cat "$out/$child/status")" != done ] || [ -e "$out/$child/buffered/status" ]; then
      [ "$(cat "$dir/status")" != done ] || echo "sub-unit $child not mapped or buffered" > "$dir/status"
    elif [ "$(cat "$dir/status")" = done ] \
         && ! diff <(stubs_of "$dir/ports.v" | ports_of /dev/stdin "$child") \
                   <(ports_of "$out/$child/buffered/netlist.v" "$child") > "$out/$child/ports.diff"; then
      echo "ports of sub-unit $child differ, see $out/$child/ports.diff" > "$dir/status"
    fi
  done
  if [ -n "$(children_of "$name")" ] && [ -s "$dir/modules.txt" ]; then
    scale_modules "$name"
  fi

  if [ "$name" != dpf_build ] && [ "$(cat "$dir/status")" = done ]; then
    buffer_unit "$name" || echo failed > "$dir/buffered/status"
  fi
  touch "$dir/finished"
}

# Sub-unit rows of a parent's module table, counted once per instance
scale_modules() {
  local name=$1 dir=$out/$1 child count
  {
    tail -n +2 "$dir/modules.txt"
    for entry in $DPF_SUBUNITS; do
      child=${entry%%:*}
      [ "${entry#*:}" = "$name:${entry##*:}" ] || continue
      count=${entry##*:}
      tail -n +2 "$out/$child/modules.txt" \
        | awk -v n="$count" '{
            area = $NF; cells = $(NF-1); inst = $(NF-2); NF -= 3
            printf "%-36s %9d %10d %12.1f\n", $0, inst * n, cells * n, area * n}'
    done
  } | awk '{print $(NF-1) "\t" $0}' | sort -nr | cut -f2- \
    | sed '1i Module                                Instances      Cells     Area/um2' > "$dir/modules.tmp"
  mv "$dir/modules.tmp" "$dir/modules.txt"
}
export -f scale_modules
export -f map_one
export out lib_dir files

# Sub-units start ahead of their parent, which waits for them
for name in $unit_names dpf_build; do
  children_of "$name"
  echo "$name"
done | xargs -P "$jobs" -I{} bash -c 'map_one {}'

mapped=()
missing=()
for name in $unit_names; do
  if [ "$(cat "$out/$name/status")" = done ]; then mapped+=("$name"); else missing+=("$name"); fi
done
mapped_subunits=()
for name in $subunit_names; do
  [ "$(cat "$out/$name/status")" != done ] || mapped_subunits+=("$name")
done
[ "$(cat "$out/dpf_build/status")" = done ] \
  || { echo "synth: the top level did not map, see $out/dpf_build/yosys.log"; exit 1; }
for name in "${mapped[@]}"; do
  [ ! -e "$out/$name/buffered/status" ] || { echo "synth: $name could not be buffered or timed"; exit 1; }
done

# ----------------------------------------------------------------------------
# Block: every buffered unit netlist under the top level, timed as one
# ----------------------------------------------------------------------------

# One empty module per unit, with the ports the top level connects
stubs_of "$out/dpf_build/ports.v" > "$out/dpf_build/stubs.v"

netlists="$out/dpf_build/netlist.v"
census=""
for name in $unit_names; do
  if [ "$(cat "$out/$name/status")" = done ]; then
    netlist=$out/$name/buffered/netlist.v
    census="$census $name $out/$name/buffered/census.txt"
  else
    netlist=$out/$name/stub.v
    awk -v unit="$name" '/^module / {keep = ($2 == unit)} keep; /^endmodule/ {keep = 0}' \
      "$out/dpf_build/stubs.v" > "$netlist"
    printf '%-32s %d\n%-32s %d\n%-32s %.1f\n' Cells 0 Flops 0 Area/um2 0 > "$out/$name/census.txt"
    census="$census $name $out/$name/census.txt"
  fi
  [ -n "$(ports_of "$netlist" "$name")" ] || { echo "synth: no port found in $netlist"; exit 1; }
  if ! diff <(ports_of "$out/dpf_build/stubs.v" "$name") <(ports_of "$netlist" "$name") \
       > "$out/$name/ports.diff"; then
    echo "synth: ports of $name differ from the top level's, see $out/$name/ports.diff"; exit 1
  fi
  netlists="$netlists $netlist"
done

mkdir -p "$out/block"
block_rc=0
DPF_TOP=dpf_build DPF_TOP_NETLIST=$out/dpf_build/netlist.v DPF_NETLISTS=$netlists \
  DPF_UNITS=$unit_names DPF_CENSUS=$census DPF_LIBS=$libs DPF_SDC=syn/dpf.sdc DPF_OUT=$out/block \
  DPF_PATHS=20 /usr/bin/time -v -o "$out/block/time.txt" \
  sta -no_splash -exit syn/block.tcl > "$out/block/sta.log" 2>&1 || block_rc=$?
resources "$out/block/time.txt" "time block" > "$out/block/resources.txt" || true
if (( block_rc )) || grep -q "^Error" "$out/block/sta.log"; then
  tail -5 "$out/block/sta.log"
  echo "synth: the block timing failed, see $out/block/sta.log"; exit 1
fi
for report in summary units paths worst_path; do
  [ -s "$out/block/$report.txt" ] || { echo "synth: $out/block/$report.txt missing"; exit 1; }
done

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

field() {
  local value
  value=$(awk -v key="$2" 'index($0, key "  ") == 1 {v = substr($0, length(key) + 1); sub(/^ +/, "", v); print v}' "$1")
  [ -n "$value" ] || { echo "synth: $2 not found in $1" >&2; return 1; }
  echo "$value"
}

slack=$(field "$out/block/summary.txt" "Worst setup slack/ps")
failing=$(field "$out/block/summary.txt" "Failing endpoints")
[[ $slack =~ ^-?[0-9]+\.[0-9]$ ]] || { echo "synth: unparsed slack '$slack'"; exit 1; }
[[ $failing =~ ^[0-9]+$ ]] || { echo "synth: unparsed endpoint count '$failing'"; exit 1; }

# Unit instances as the units table counts them
while read -r unit count; do
  found=$(awk -v unit="$unit" '$1 == unit {print $2}' "$out/block/units.txt")
  [ "$found" = "$count" ] || { echo "synth: $unit has ${found:-no} instances, not $count"; exit 1; }
done < <(printf '%s\n' "${units[@]}")

{
  echo "Downpour-PF default build, synthesized unit by unit and timed as one block"
  echo
  echo "Placement: none. Wire parasitics: none, so every net is timed with its pin loads only."
  echo "Buffers: OpenROAD buffer_ports on the inputs and repair_design in its pre-placement mode,"
  echo "run on each unit netlist, so a net between units ends in one input buffer per unit instance."
  if (( ${#missing[@]} )); then
    echo "Missing units: ${missing[*]}, linked as empty modules, so no path through them is timed."
  fi
  if [ -n "$SYNTH_REUSE" ]; then
    echo "Reused: $SYNTH_REUSE, mapped and buffered by an earlier run in this folder."
  fi
  echo
  cat "$out/block/summary.txt"
  echo
  echo "Units, each counted once per instance"
  cat "$out/block/units.txt"
  echo
  echo "Sub-units, mapped once and linked under their parent, whose row above includes them"
  printf '%-13s %-10s %9s %10s %9s %12s\n' Sub-unit Parent Instances Cells Flops Area/um2
  for entry in "${subunits[@]}"; do
    read -r name parent count <<< "$entry"
    if [ "$(cat "$out/$name/status")" = done ] && [ ! -e "$out/$name/buffered/status" ]; then
      printf '%-13s %-10s %9d %10d %9d %12.1f\n' "$name" "$parent" "$count" \
        $(( count * $(field "$out/$name/buffered/census.txt" Cells) )) \
        $(( count * $(field "$out/$name/buffered/census.txt" Flops) )) \
        "$(awk -v n="$count" -v a="$(field "$out/$name/buffered/census.txt" Area/um2)" 'BEGIN {print n * a}')"
    else
      printf '%-13s %-10s %9d %s\n' "$name" "$parent" "$count" "not mapped"
    fi
  done
  echo
  echo "Worst paths, one per endpoint"
  cat "$out/block/paths.txt"
  echo
  echo "Steps"
  printf '%-24s %9s %9s %9s\n' Step "Wall/s" "CPU/s" "Peak/MB"
  for name in $subunit_names $unit_names dpf_build; do
    cat "$out/$name/resources.txt"
  done
  for name in "${mapped_subunits[@]}" "${mapped[@]}"; do
    cat "$out/$name/buffered/resources.txt" "$out/$name/buffered/alone/resources.txt"
  done
  cat "$out/block/resources.txt"
  echo
  echo "Each unit alone against port budgets, a diagnostic"
  printf '%-13s %9s %9s\n' Unit "Slack/ps" Failing
  for name in "${mapped_subunits[@]}" "${mapped[@]}"; do
    printf '%-13s %9s %9s\n' "$name" \
      "$(field "$out/$name/buffered/alone/summary.txt" "Worst setup slack/ps")" \
      "$(field "$out/$name/buffered/alone/summary.txt" "Failing endpoints")"
  done
  echo
  echo "Mapping status"
  for name in $subunit_names $unit_names dpf_build; do
    printf '%-13s %s\n' "$name" "$(cat "$out/$name/status")"
  done
} > "$out/report.txt"
cat "$out/report.txt"

(( ${#missing[@]} == 0 )) || { echo "synth: ${missing[*]} did not map, see $out/<unit>/passes.txt"; exit 1; }

# The clock is the specification's, so negative slack fails the target
if awk -v s="$slack" 'BEGIN {exit !(s < 0)}'; then
  echo "synth: setup not met at 2500 ps, $failing failing endpoints, worst paths in $out/block/paths.txt"
  exit 1
fi
echo "synth: setup met at 2500 ps over the whole block"
