#!/usr/bin/env bash
# ============================================================================
# synth.sh : Synthesize the default build unit by unit and time it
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
for tool in yosys sta; do
  command -v "$tool" > /dev/null || { echo "synth: $tool not found"; exit 1; }
done

# Unit, instances in the default build
units=(
  "dpf_hwc  1"
  "dpf_pfq  1"
  "dpf_str  1"
  "dpf_idx  1"
  "dpf_csr  1"
  "dpf_mif  1"
  "dpf_ifl  1"
  "dpf_thr  1"
  "dpf_pbuf 16"
  "dpf_rec  16"
)

export TMPDIR=/tmp
export DPF_ABC_SCRIPT=$FLOW_HOME/scripts/abc_area.script
export DPF_LCU_MAP=$FLOW_HOME/platforms/common/lcu_kogge_stone.v
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs="$(ls "$lib_dir"/asap7sc7p5t_{AO,INVBUF,OA,SEQ,SIMPLE}_RVT_SS_nldm_*.lib* "$lib_dir"/fake*.lib | tr '\n' ' ')"
files="$(sed "s|^|$root/|" rtl/dpf.f | tr '\n' ' ')"
mkdir -p "$out"

# ----------------------------------------------------------------------------
# One unit: netlist, then slow-corner timing against the block's SDC
# ----------------------------------------------------------------------------

synth_unit() {
  local unit=$1 dir=$out/$1 start
  start=$(date +%s)
  rm -rf "$dir" && mkdir -p "$dir"
  if ! yosys -q -l "$dir/yosys.log" -c syn/synth.tcl -- "$unit" "$dir" "$lib_dir" $files \
       > /dev/null 2>&1; then
    echo "synth: $unit failed, see $dir/yosys.log"; return 1
  fi
  if ! DPF_TOP=$unit DPF_NETLIST=$dir/netlist.v DPF_LIBS=$libs DPF_SDC=syn/dpf.sdc DPF_OUT=$dir \
       DPF_PATHS=20 sta -no_splash -exit syn/sta.tcl > "$dir/sta.log" 2>&1; then
    echo "synth: timing of $unit failed, see $dir/sta.log"; return 1
  fi
  if grep -q "^Error" "$dir/sta.log"; then
    echo "synth: timing of $unit reported errors, see $dir/sta.log"; return 1
  fi
  for report in summary paths units; do
    [ -s "$dir/$report.txt" ] || { echo "synth: $dir/$report.txt missing"; return 1; }
  done
  echo "synth: $unit in $(( $(date +%s) - start )) s"
}
export -f synth_unit
export out lib_dir libs files

printf '%s\n' "${units[@]}" | awk '{print $1}' \
  | xargs -P "${JOBS:-$(nproc)}" -I{} bash -c 'synth_unit {}' \
  || { echo "synth: a unit failed"; exit 1; }

# ----------------------------------------------------------------------------
# Summary over the units, each counted once per instance
# ----------------------------------------------------------------------------

value() { awk -F'  +' -v key="$2" '$1 == key {print $2}' "$out/$1/summary.txt"; }

{
  printf '%-10s %9s %10s %12s %9s %9s %s\n' Unit Instances Cells "Area/um2" "Slack/ps" Failing Macros
  for entry in "${units[@]}"; do
    read -r unit count <<< "$entry"
    macros=$(awk -F'  +' '/^Macro fake/ {sub(/^Macro /, "", $1); printf "%s%s x%s", sep, $1, $2; sep=", "}' \
      "$out/$unit/summary.txt")
    printf '%-10s %9d %10s %12s %9s %9s %s\n' "$unit" "$count" "$(value "$unit" Cells)" \
      "$(value "$unit" Area/um2)" "$(value "$unit" 'Worst setup slack/ps')" \
      "$(value "$unit" 'Failing endpoints')" "${macros:--}"
  done
} > "$out/units.txt"

awk 'NR > 1 {
       cells += $2 * $3; area += $2 * $4; failing += $2 * $6
       if (NR == 2 || $5 < worst) {worst = $5; unit = $1}
     }
     END {
       printf "%-28s %d\n", "Cells", cells
       printf "%-28s %.1f\n", "Area/um2", area
       printf "%-28s %.1f (%s)\n", "Worst setup slack/ps", worst, unit
       printf "%-28s %d\n", "Failing endpoints", failing
     }' "$out/units.txt" > "$out/summary.txt"
for entry in "${units[@]}"; do
  read -r unit count <<< "$entry"
  awk -F'  +' -v n="$count" '/^Macro fake/ {sub(/^Macro /, "", $1); print $1, $2 * n}' "$out/$unit/summary.txt"
done | awk '{total[$1] += $2} END {for (m in total) printf "%-28s %d\n", "Macro " m, total[m]}' \
  | sort >> "$out/summary.txt"

# Twenty worst endpoints over every unit
{
  head -1 "$out/dpf_hwc/paths.txt"
  for entry in "${units[@]}"; do
    read -r unit count <<< "$entry"
    tail -n +2 "$out/$unit/paths.txt"
  done | sort -g -k2 | head -20
} > "$out/paths.txt"

cat "$out/units.txt" "$out/summary.txt"

# The clock is the specification's, so negative slack fails the target
slack=$(awk '/^Worst setup slack/ {print $4}' "$out/summary.txt")
[ -n "$slack" ] || { echo "synth: worst slack not found in $out/summary.txt"; exit 1; }
if awk -v s="$slack" 'BEGIN {exit !(s < 0)}'; then
  echo "synth: setup not met at 2500 ps, worst paths in $out/paths.txt"; exit 1
fi
echo "synth: setup met at 2500 ps in every unit"
