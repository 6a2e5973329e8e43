#!/usr/bin/env bash
# ============================================================================
# run_unit.sh : Build one unit testbench and run its test list
# ============================================================================
# usage: run_unit.sh UNIT BUILD_DIR "VERILATOR FLAGS" "RUN FLAGS"
# tests.txt lines: NAME [+plusargs]   or   known-fail NAME [+plusargs]
set -u
unit=$1; out=$2; vcmd=$3; rflags=$4

# Verilator runs its C++ build as make -j N, outside the job server of the
# calling make, so the C++ is generated here and built by make directly. That
# make takes its jobs from the job server, or from -j N in the command.
verilate() {
  local top=$1 mdir=$2 words word next= build=0 gen=() mk=()
  shift 2
  read -ra words <<< "$vcmd"
  for word in "${words[@]}"; do
    case $next in
      make) mk+=("$word"); next=; continue ;;
      jobs) gen+=("$word"); mk+=(-j "$word"); next=; continue ;;
    esac
    case $word in
      --binary) gen+=(--cc --exe --main --timing); build=1 ;;
      -MAKEFLAGS) next=make ;;
      -j) gen+=("$word"); next=jobs ;;
      *) gen+=("$word") ;;
    esac
  done
  if [ $build -eq 0 ]; then
    "${words[@]}" "$@" -Mdir "$mdir" -o "$top"
    return
  fi
  "${gen[@]}" "$@" -Mdir "$mdir" -o "$top" && ${MAKE:-make} -C "$mdir" -f "V$top.mk" "${mk[@]}"
}

dir=dv/unit/$unit
mkdir -p "$out"
case "$vcmd" in
  *--coverage*) export COVERAGE_DIR="$out/coverage"; mkdir -p "$COVERAGE_DIR";;
esac
extra=()
[ -f "$dir/files.f" ] && extra=(-f "$dir/files.f")
if ! verilate "tb_$unit" "$out/obj" -f rtl/dpf.f "${extra[@]}" --top-module "tb_$unit" > "$out/build.log" 2>&1; then
  tail -40 "$out/build.log"; echo "FAIL $unit: build"; exit 1
fi
exec "$(dirname "$0")/run_list.sh" "$dir/tests.txt" "$out/obj/tb_$unit" "$out" "$rflags" "$unit"
