#!/usr/bin/env bash
# ============================================================================
# synth.sh : Synthesize one build and time it at the slow corner
# ============================================================================
# usage: syn/synth.sh BUILD_DIR [BUILD]
set -euo pipefail
out=$1
build=${2:-0}
root=$(pwd)

[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] \
  || { echo "synth: FLOW_HOME does not hold the OpenROAD flow scripts"; exit 1; }
for tool in yosys openroad sta; do
  command -v "$tool" > /dev/null || { echo "synth: $tool not found"; exit 1; }
done

mkdir -p "$out"
export TMPDIR=/tmp
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$root/$out/orfs"
      DPF_BUILD="$build")
results=$out/orfs/results/asap7/dpf_b$build/base
netlist=$results/1_2_yosys.v

# Synthesis
start=$(date +%s)
if ! "${flow[@]}" synth > "$out/flow.log" 2>&1; then
  tail -30 "$out/flow.log"; echo "synth: flow failed, see $out/flow.log"; exit 1
fi
echo "synth: netlist written in $(( ($(date +%s) - start) / 60 )) min"
[ -s "$netlist" ] || { echo "synth: $netlist missing"; exit 1; }

# Timing
libs=$("${flow[@]}" -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
[ -n "$libs" ] || { echo "synth: no slow-corner libraries"; exit 1; }
rm -f "$out/summary.txt" "$out/paths.txt" "$out/units.txt"
DPF_NETLIST=$netlist DPF_LIBS=$libs DPF_SDC=syn/dpf.sdc DPF_OUT=$out DPF_PATHS=20 \
  sta -no_splash -exit syn/sta.tcl > "$out/sta.log" 2>&1 \
  || { tail -20 "$out/sta.log"; echo "synth: timing failed, see $out/sta.log"; exit 1; }
for report in summary paths units; do
  [ -s "$out/$report.txt" ] || { echo "synth: $out/$report.txt missing"; exit 1; }
done
if grep -q "^Error" "$out/sta.log"; then
  grep "^Error" "$out/sta.log" | head; echo "synth: timing run reported errors"; exit 1
fi
cat "$out/summary.txt"

# The clock is the specification's, so negative slack fails the target
slack=$(awk -F'  +' '/^Worst setup slack/ {print $2}' "$out/summary.txt")
[ -n "$slack" ] || { echo "synth: worst slack not found in $out/summary.txt"; exit 1; }
if awk -v s="$slack" 'BEGIN {exit !(s < 0)}'; then
  echo "synth: setup not met at 2500 ps, worst paths in $out/paths.txt"; exit 1
fi
echo "synth: setup met at 2500 ps"
