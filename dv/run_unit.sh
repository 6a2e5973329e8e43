#!/usr/bin/env bash
# ============================================================================
# run_unit.sh : Build one unit testbench and run its test list
# ============================================================================
# usage: run_unit.sh UNIT BUILD_DIR "VERILATOR FLAGS" "RUN FLAGS"
# tests.txt lines: NAME [+plusargs]   or   known-fail NAME [+plusargs]
set -u
unit=$1; out=$2; vcmd=$3; rflags=$4

source "$(dirname "$0")/verilate.sh"

dir=dv/unit/$unit
mkdir -p "$out"
rm -rf "$out/coverage"
case "$vcmd" in
  *--coverage*) export COVERAGE_DIR="$out/coverage"; mkdir -p "$COVERAGE_DIR";;
esac
extra=()
[ -f "$dir/files.f" ] && extra=(-f "$dir/files.f")
begin=$SECONDS
if ! verilate "$vcmd" "tb_$unit" "$out/obj" -f rtl/dpf.f "${extra[@]}" --top-module "tb_$unit" > "$out/build.log" 2>&1; then
  tail -40 "$out/build.log"; echo "FAIL $unit: build"; exit 1
fi
echo "BUILT $unit [$verilate_time, $((SECONDS - begin)) s]"
exec "$(dirname "$0")/run_list.sh" "$dir/tests.txt" "$out/obj/tb_$unit" "$out" "$rflags" "$unit"
