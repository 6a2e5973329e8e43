#!/usr/bin/env bash
# ============================================================================
# run.sh : Gate-level simulations of the synthesized netlist
# ============================================================================
# usage: run.sh OUT_DIR NETLIST BUILD "TESTS" "VERILATOR COMMAND" "RUN FLAGS"
# TESTS are names from dv/top/tests.txt for BUILD, run on the netlist.
set -u
out=$1; netlist=$2; build=$3; tests=$4; vcmd=$5; rflags=$6

source "$(dirname "$0")/../verilate.sh"

fail() {
  echo "gls: $*"
  exit 1
}

for tool in iverilog vvp verilator timeout; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
[ -n "$tests" ] || fail "no top-level test named"
[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME is not set"
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
cell_models=("$cells"/*RVT*.v "$cells/empty.v")
for f in "${cell_models[@]}"; do
  [ -f "$f" ] || fail "cell model $f missing"
done
(( ${#cell_models[@]} == 6 )) || fail "expected five RVT cell model files and empty.v in $cells"
[ -s "$netlist" ] || fail "netlist $netlist missing"

# Macro models, the register files of the unit testbench and the one-port RAM
macro_models=(
  dv/unit/ram/dpf_ram_model_pkg.sv
  dv/unit/ram/tb_regfile_model.sv
  dv/unit/ram/fakeregfile_32x46.sv
  dv/unit/ram/fakeregfile_64x64.sv
  dv/unit/ram/fakeregfile_128x64.sv
  dv/gls/tb_sram_model.sv
  dv/gls/fakeram7_64x25.sv
)
for f in "${macro_models[@]}"; do
  [ -f "$f" ] || fail "macro model $f missing"
done

# Every macro in the netlist needs a model
for macro in $(grep -o '^ *fake[a-z0-9_]*x[0-9]* ' "$netlist" | sort -u); do
  grep -q "^module $macro " "${macro_models[@]}" || fail "no simulation model of $macro"
done

status=0

# ----------------------------------------------------------------------------
# Port layout
# ----------------------------------------------------------------------------

mkdir -p "$out/fields"
if ! verilator --binary -Wno-fatal -Wno-lint -Wno-style rtl/dpf_pkg.sv dv/gls/tb_gls_fields.sv \
     --top-module tb_gls_fields -GBuild="$build" -Mdir "$out/fields/obj" > "$out/fields/build.log" 2>&1; then
  tail -20 "$out/fields/build.log"; fail "port layout build failed"
fi
"$out/fields/obj/Vtb_gls_fields" +verilator+quiet | grep '^localparam ' > "$out/fields/tb_gls_fields.svh"
[ "$(wc -l < "$out/fields/tb_gls_fields.svh")" -eq 23 ] || fail "port layout incomplete, see $out/fields"
if grep -q -- '= -1;' "$out/fields/tb_gls_fields.svh"; then
  fail "a control field was not found, see $out/fields/tb_gls_fields.svh"
fi

# ----------------------------------------------------------------------------
# Top-level tests on the netlist in Verilator
# ----------------------------------------------------------------------------

mkdir -p "$out/top"
: > "$out/top/tests.txt"
for test in $tests; do
  awk -v b="$build" -v t="$test" '$1 == b && $2 == t {$1 = ""; print}' dv/top/tests.txt >> "$out/top/tests.txt"
  grep -q "^ *$test " "$out/top/tests.txt" || fail "$test is not a build $build test in dv/top/tests.txt"
done

begin=$SECONDS
if verilate "$vcmd" tb_top "$out/top/obj" rtl/dpf_pkg.sv -f dv/top/files.f dv/gls/dpf_top.sv \
     "$netlist" "${cell_models[@]}" "${macro_models[@]}" --top-module tb_top -GBuild="$build" +define+DPF_GATE_LEVEL \
     > "$out/top/build.log" 2>&1; then
  echo "gls: Verilator build [$verilate_time, $((SECONDS - begin)) s]"
  "$(dirname "$0")/../run_list.sh" "$out/top/tests.txt" "$out/top/obj/tb_top" "$out/top" "$rflags" gls/top \
    || status=1
else
  tail -40 "$out/top/build.log"
  echo "FAIL gls/top: Verilator build of the netlist failed [$((SECONDS - begin)) s]"
  status=1
fi

# ----------------------------------------------------------------------------
# Reset from unknown state in Icarus
# ----------------------------------------------------------------------------

# Icarus cannot honour some specify paths of the flop models, which hold no
# function, so those warnings are left out of a failing build's log. The
# compile is held to GLS_ICARUS_MB of memory, because it takes about 16 kB per
# cell instance and would otherwise push the layout runs out of memory.
mkdir -p "$out/icarus"
limit_mb=${GLS_ICARUS_MB:-12000}
begin=$SECONDS
if (ulimit -v $((limit_mb * 1024))
    /usr/bin/time -f "%M" -o "$out/icarus/build.peak" iverilog -g2012 -o "$out/icarus/tb_gls.vvp" \
      -I "$out/fields" -s tb_gls "${cell_models[@]}" dv/gls/tb_gls.sv "$netlist" "${macro_models[@]}" \
      > "$out/icarus/build.log" 2>&1); then
  echo "gls: Icarus build [$((SECONDS - begin)) s, $(($(tail -1 "$out/icarus/build.peak") / 1024)) MB peak]"
  start=$(child_cpu)
  begin=$SECONDS
  timeout "${GLS_TIMEOUT:-7200}" vvp -n "$out/icarus/tb_gls.vvp" > "$out/icarus/run.log" 2>&1
  rc=$?
  took="$(seconds $(($(child_cpu) - start))) s CPU, $((SECONDS - begin)) s"
  if [ $rc -eq 0 ] && [ "$(tail -n 1 "$out/icarus/run.log")" = "TEST PASSED" ]; then
    echo "PASS gls/reset_known [$took]"
  else
    echo "FAIL gls/reset_known (rc $rc) [$took]"
    grep -E 'ERROR|^gls:' "$out/icarus/run.log" | head -40
    status=1
  fi
else
  grep -v "sorry: ifnone" "$out/icarus/build.log" | tail -20
  echo "FAIL gls/reset_known: Icarus build failed within $limit_mb MB [$((SECONDS - begin)) s]"
  status=1
fi

exit $status
