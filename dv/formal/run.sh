#!/usr/bin/env bash
# ============================================================================
# run.sh : One formal proof and its Verilator run
# ============================================================================
# usage: run.sh PROOF BUILD_DIR "VERILATOR FLAGS" "RUN FLAGS"
# The proof's seed and cycle count are in dv/formal/sim.txt.
set -u
proof=$1; out=$2; vcmd=$3; rflags=$4
dir=dv/formal/$proof
sby_file=$dir/$proof.sby
limit=${FORMAL_TIMEOUT:-1800}
for tool in sby yosys yosys-abc yosys-smtbmc yices-smt2 bitwuzla verilator; do
  command -v $tool > /dev/null || { echo "FAIL formal $proof: $tool not found"; exit 1; }
done
read -r _ seed_name seed cycles < <(awk -v p="$proof" '$1 == p' dv/formal/sim.txt)
[ -n "${cycles:-}" ] || { echo "FAIL formal $proof: no row in dv/formal/sim.txt"; exit 1; }
mkdir -p "$out"
work=$(cd "$out" && pwd)/sby

# Proof
rm -rf "$work"
(cd "$dir" && TMPDIR=/tmp timeout "$limit" sby -f "$proof.sby" -d "$work") > "$out/sby.log" 2>&1
verdict=$(awk '{print $1}' "$work/status" 2>/dev/null)
engine=$(awk '/^\[engines\]/ {getline; print; exit}' "$sby_file")
mode=$(awk '$1 == "mode" {print $2}' "$sby_file")
depth=$(awk '$1 == "depth" {print $2}' "$sby_file")
case "$mode/$engine" in
  prove/abc*)    bound="unbounded" ;;
  prove/smtbmc*) bound="unbounded (k-induction, k = $depth)" ;;
  *)             bound="bounded, depth $depth" ;;
esac
if [ "$verdict" != PASS ]; then
  grep -E "failed assertion|ERROR|error" "$out/sby.log" | head -5
  echo "FAIL formal $proof: ${verdict:-no verdict (time-out or crash)}, $engine, $bound"; exit 1
fi
echo "PASS formal $proof: $engine, $bound"

# Same properties as concurrent SVA in Verilator
if ! $vcmd -f rtl/dpf.f "$dir/${proof}_fv.sv" "$dir/${proof}_tb.sv" --top-module "${proof}_tb" \
     -Mdir "$out/obj" -o "${proof}_tb" > "$out/build.log" 2>&1; then
  tail -20 "$out/build.log"; echo "FAIL formal $proof: simulation build"; exit 1
fi
timeout "$limit" "$out/obj/${proof}_tb" $rflags +verilator+seed+$seed +cycles=$cycles > "$out/sim.log" 2>&1
rc=$?
if [ $rc -ne 0 ] || ! grep -q "PASS" "$out/sim.log"; then
  grep -E "Error|error|fatal" "$out/sim.log" | head -5
  echo "FAIL formal $proof: simulation, seed $seed_name, exit $rc"; exit 1
fi
echo "PASS formal $proof: simulation, seed $seed_name, $(grep -o 'PASS.*' "$out/sim.log" | cut -c6-)"
