#!/usr/bin/env bash
# ============================================================================
# run.sh : Gate-level simulation of units of build 1, one at a time
# ============================================================================
# usage: run.sh OUT_DIR "UNITS" "TESTS" "VERILATOR COMMAND" "RUN FLAGS"
# TESTS are names from dv/top/tests.txt for build 1, run with one unit as a
# netlist and the rest in RTL.
set -u
out=$1; units=$2; tests=$3; vcmd=$4; rflags=$5
build=1
here=$(dirname "$0")

source "$here/../verilate.sh"

fail() {
  echo "gls: $*"
  exit 1
}

for tool in yosys iverilog vvp verilator timeout python3 /usr/bin/time; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done
[ -n "$units" ] || fail "no unit named"
[ -n "$tests" ] || fail "no top-level test named"
[ -n "${FLOW_HOME:-}" ] && [ -d "$FLOW_HOME/platforms/asap7/lib/NLDM" ] \
  || fail "FLOW_HOME does not hold the ASAP7 platform"
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
cell_models=("$cells"/*RVT*.v "$cells/empty.v")
for f in "${cell_models[@]}"; do
  [ -f "$f" ] || fail "cell model $f missing"
done
(( ${#cell_models[@]} == 6 )) || fail "expected five RVT cell model files and empty.v in $cells"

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

# The configuration package of a unit follows the design's own package
read -ra rtl_files <<< "$(tr '\n' ' ' < rtl/dpf.f)"
[ "${rtl_files[0]:-}" = rtl/dpf_pkg.sv ] || fail "rtl/dpf.f does not begin with rtl/dpf_pkg.sv"
export TMPDIR=/tmp

# ----------------------------------------------------------------------------
# Limits
# ----------------------------------------------------------------------------

# Every step runs with its address space held to GLS_MEM_GB, which is never
# below its resident size, so a step that would need more fails there. The
# peak is the resident size of the largest process of the step.
mem_gb=${GLS_MEM_GB:-10}
stages=${GLS_STAGES:-reset smoke}
for word in $stages; do
  [[ $word == reset || $word == smoke ]] || fail "unknown stage '$word' in GLS_STAGES (reset, smoke)"
done
synth_limit=${GLS_SYNTH_LIMIT:-10800}
sim_limit=${GLS_TIMEOUT:-7200}
peak_mb=0

# usage: limited NAME COMMAND..., output in NAME.log, peak in NAME.peak
limited() {
  local name=$1 rc kb
  shift
  (
    ulimit -v $((mem_gb * 1024 * 1024))
    exec /usr/bin/time -f '%M' -o "$name.peak" "$@"
  ) > "$name.log" 2>&1
  rc=$?
  kb=$(tail -n 1 "$name.peak" 2> /dev/null)
  if [[ $kb =~ ^[0-9]+$ ]]; then
    (( kb / 1024 > peak_mb )) && peak_mb=$((kb / 1024))
  else
    echo "gls: no peak memory for $name"
    rc=1
  fi
  return $rc
}

# Cause of a failed step, from its log
cause_of() {
  if grep -qiE 'bad_alloc|cannot allocate|out of memory|memory exhausted' "$1.log"; then
    echo "stopped at the limit of $mem_gb GB"
  elif grep -q 'non-zero status 124' "$1.peak" 2> /dev/null; then
    echo "stopped at the time limit"
  elif grep -q 'Command terminated by signal' "$1.peak" 2> /dev/null; then
    echo "$(grep -o 'signal [0-9]*' "$1.peak")"
  elif grep -qE 'signal 9\b|status 137' "$1.log" "$1.peak" 2> /dev/null; then
    echo "killed by signal 9, as by a memory limit of the machine below $mem_gb GB"
  else
    echo "see $1.log"
  fi
}

# ----------------------------------------------------------------------------
# Unit parameters
# ----------------------------------------------------------------------------

# Configuration fields that syn/pnr/config.mk lowers for one layout unit
layout_fields_of() {
  MAKEFLAGS= make -s --no-print-directory -f syn/pnr/config.mk --eval 'gls-fields: ; @echo $(PNR_CFG)' \
    PNR_TOP="$1" PNR_ROOT="$PWD" gls-fields
}

# Sets fields to the union of the lowered fields of the unit's layout, which
# is the unit itself or, for a split unit, its sub-units
layout_sizes_of() {
  local unit=$1 part parts=() words list i j found
  for part in ${GLS_LAYOUT_UNITS:-}; do
    [[ $part == "$unit" || $part == "${unit}_"* ]] && parts+=("$part")
  done
  (( ${#parts[@]} )) || fail "$unit: no layout unit in GLS_LAYOUT_UNITS, so its layout sizes are unknown"
  for part in "${parts[@]}"; do
    list=$(layout_fields_of "$part") || fail "$unit: fields of $part unreadable in syn/pnr/config.mk"
    read -ra words <<< "$list"
    (( ${#words[@]} % 2 == 0 )) || fail "$part: fields and values do not pair up in syn/pnr/config.mk"
    for ((i = 0; i < ${#words[@]}; i += 2)); do
      found=0
      for ((j = 0; j < ${#fields[@]}; j += 2)); do
        [ "${fields[j]}" = "${words[i]}" ] || continue
        [ "${fields[j + 1]}" = "${words[i + 1]}" ] || fail "$unit: sub-units lower ${words[i]} to different values"
        found=1
      done
      (( found )) || fields+=("${words[i]}" "${words[i + 1]}")
    done
  done
}

# Sets fixed (name value pairs), fields (Field value pairs of the
# configuration), variant (a parameter name) and values (its values)
params_of() {
  local word key value
  fixed=(); fields=(); variant=; values=(0)
  read -ra words <<< "$(awk -v u="$1" '$1 == u {$1 = ""; print}' "$here/units.txt")"
  for word in "${words[@]}"; do
    key=${word%%=*}
    value=${word#*=}
    [ "$key" != "$word" ] && [ -n "$value" ] || fail "$1: unreadable parameter '$word' in $here/units.txt"
    if [[ $value == *,* ]]; then
      [ -z "$variant" ] || fail "$1: more than one parameter with several values"
      variant=$key
      IFS=, read -ra values <<< "$value"
    else
      fixed+=("$key" "$value")
    fi
  done
  [[ " ${GLS_AT_LAYOUT:-} " == *" $1 "* ]] && layout_sizes_of "$1"
  return 0
}

# Ports of a netlist module as direction, name and width, in order
ports_of() {
  awk '/^module / {module = 1}
       module && !header {header = /\);$/; next}
       header && !/^ *(input|output|wire|reg) / && !/^ *$/ {exit}
       /^ *(input|output) / {
         sub(/;$/, ""); w = 1
         if ($2 ~ /^\[/) {split($2, r, /[\[:\]]/); w = r[2] - r[3] + 1; name = $3} else name = $2
         print $1, name, w
       }' "$1"
}

# ----------------------------------------------------------------------------
# Stages of one unit
# ----------------------------------------------------------------------------

# Netlist of each variant. Sets netlists, names and unit_cells.
synthesize() {
  local unit=$1 dir=$2 i value name params cells_of
  netlists=(); names=(); unit_cells=0
  for ((i = 0; i < ${#values[@]}; i++)); do
    value=${values[i]}
    name=${unit}_gate${variant:+_$variant$value}
    params=(Cfg dpf_unit_cfg_pkg::UnitCfg "${fixed[@]}")
    [ -n "$variant" ] && params+=("$variant" "$value")
    mkdir -p "$dir/$name"
    echo "gls: $unit synthesis${variant:+ of $variant=$value}"
    if ! limited "$dir/$name/synth" timeout "$synth_limit" yosys -q -t -l "$dir/$name/yosys.log" \
         -c syn/gls.tcl -- "$unit" "$name" "$dir/$name" "$lib_dir" "${params[*]}" \
         rtl/dpf_pkg.sv "$dir/dpf_unit_cfg_pkg.sv" "${rtl_files[@]:1}"; then
      echo "gls: $unit synthesis failed ($(cause_of "$dir/$name/synth"))"
      tail -5 "$dir/$name/yosys.log"
      return 1
    fi
    cells_of=$(awk '/ cells$/ {sub(/^\[[0-9.]*\] */, ""); n = $1} END {print n}' "$dir/$name/stat.txt")
    [[ $cells_of =~ ^[0-9]+$ ]] || { echo "gls: $unit cell count unparsed in $dir/$name/stat.txt"; return 1; }
    unit_cells=$((unit_cells + cells_of))
    for macro in $(grep -o '^ *fake[a-z0-9_]*x[0-9]* ' "$dir/$name/netlist.v" | sort -u); do
      grep -q "^module $macro " "${macro_models[@]}" || { echo "gls: no simulation model of $macro"; return 1; }
    done
    ports_of "$dir/$name/netlist.v" > "$dir/$name/ports.txt"
    grep -q '^input clk_i 1$' "$dir/$name/ports.txt" && grep -q '^input rst_ni 1$' "$dir/$name/ports.txt" \
      && grep -q '^output ' "$dir/$name/ports.txt" || { echo "gls: ports of $name unparsed"; return 1; }
    netlists+=("$dir/$name/netlist.v")
    names+=("$name")
  done
}

# Stand-in for the unit in the top level, with its RTL header and the
# netlist that matches its parameters
write_shim() {
  local unit=$1 file=$2 i
  {
    awk -v u="$unit" '$0 ~ "^module " u "($| )" {on = 1} on {print} on && /^\);/ {exit}' "rtl/$unit.sv"
    echo
    # A netlist at lowered sizes stands in for build 1's unit only where
    # every port keeps its build-1 width
    echo "  if (Cfg != dpf_pkg::SmallCfg) begin : g_build"
    echo "    \$fatal(1, \"$unit: the netlist holds build 1${sizes:+ with $sizes} only\");"
    echo "  end"
    for ((i = 0; i < ${#fixed[@]}; i += 2)); do
      echo "  if (${fixed[i]} != ${fixed[i + 1]}) begin : g_${fixed[i]}"
      echo "    \$fatal(1, \"$unit: the netlist holds ${fixed[i]} = ${fixed[i + 1]} only\");"
      echo "  end"
    done
    while read -r direction name width; do
      echo "  if (\$bits($name) != $width) begin : g_width_$name"
      echo "    \$fatal(1, \"$unit: $name is \", \$bits($name), \" bits wide in RTL, $width in the netlist\");"
      echo "  end"
    done < "${netlists[0]%/*}/ports.txt"
    for ((i = 0; i < ${#names[@]}; i++)); do
      if [ -n "$variant" ]; then
        (( i )) && printf '  end else ' || printf '  '
        echo "if ($variant == ${values[i]}) begin : g_gate"
      else
        echo "  begin : g_gate"
      fi
      echo "    ${names[i]} u_gate (.*);"
    done
    if [ -n "$variant" ]; then
      echo "  end else begin : g_gate"
      echo "    \$fatal(1, \"$unit: no netlist for $variant \", $variant);"
    fi
    echo "  end"
    echo
    echo "endmodule"
  } > "$file"
  [ "$(head -1 "$file")" != "" ] || { echo "gls: no module header of $unit in rtl/$unit.sv"; return 1; }
}

# Top-level tests with the unit as a netlist
smoke() {
  local unit=$1 dir=$2 test f i rtl=() functions
  mkdir -p "$dir/top"
  : > "$dir/top/tests.txt"
  for test in $tests; do
    awk -v b="$build" -v t="$test" '$1 == b && $2 == t {$1 = ""; print}' dv/top/tests.txt >> "$dir/top/tests.txt"
    grep -q "^ *$test " "$dir/top/tests.txt" || { echo "gls: $test is not a build $build test"; return 1; }
  done
  for f in "${rtl_files[@]}"; do
    [ "$f" = "rtl/$unit.sv" ] || rtl+=("$f")
  done
  (( ${#rtl[@]} < ${#rtl_files[@]} )) || { echo "gls: rtl/$unit.sv is not in rtl/dpf.f"; return 1; }
  write_shim "$unit" "$dir/top/$unit.sv" || return 1

  # Verilator 5.052 decides inlining by walking every instance of a cell
  # module once per instance, so a netlist of the cell models takes time
  # quadratic in its size. It takes each netlist with every cell replaced by
  # its Liberty function instead. Verilator ignores the models' timing checks
  # and runs in two states, so the models add nothing there that the function
  # lacks, and the Icarus reset check keeps them.
  functions=()
  for ((i = 0; i < ${#names[@]}; i++)); do
    echo "gls: ${names[i]} cell functions"
    if ! limited "$dir/${names[i]}/func" timeout "$synth_limit" yosys -q -t -l "$dir/${names[i]}/func_yosys.log" \
         -c syn/gls_func.tcl -- "${names[i]}" "${netlists[i]}" "$lib_dir" "$dir/${names[i]}/netlist_func.v"; then
      tail -5 "$dir/${names[i]}/func_yosys.log"
      echo "gls: ${names[i]} cell functions failed ($(cause_of "$dir/${names[i]}/func"))"
      return 1
    fi
    functions+=("$dir/${names[i]}/netlist_func.v")
  done

  echo "gls: $unit top-level build"
  if ! limited "$dir/top/build" bash -c 'source dv/verilate.sh; verilate "$@"' _ "$vcmd" tb_top "$dir/top/obj" \
       "${rtl[0]}" "$dir/dpf_unit_cfg_pkg.sv" "${rtl[@]:1}" -f dv/top/files.f "$dir/top/$unit.sv" "${functions[@]}" \
       "${macro_models[@]}" --top-module tb_top -GBuild="$build" +define+DPF_GATE_LEVEL; then
    grep -E '%Error|Error' "$dir/top/build.log" | head -20
    echo "gls: $unit top-level build failed ($(cause_of "$dir/top/build"))"
    return 1
  fi

  # Verilator reports an elaboration $fatal as a warning, which -Wno-fatal lets pass
  if grep -A1 'USERFATAL' "$dir/top/build.log"; then
    echo "gls: the stand-in of $unit does not match its netlist${sizes:+, mapped at $sizes}"
    return 1
  fi
  if ! TEST_TIMEOUT=$sim_limit limited "$dir/top/run" "$here/../run_list.sh" "$dir/top/tests.txt" \
       "$dir/top/obj/tb_top" "$dir/top" "$rflags" "gls/$unit"; then
    grep -E '^(PASS|FAIL)' "$dir/top/run.log"
    echo "gls: $unit top-level tests failed ($(cause_of "$dir/top/run"))"
    return 1
  fi
  grep -E '^PASS' "$dir/top/run.log"
}

# Bench ports and instance of one variant, for the RTL or the netlist
write_bench_ports() {
  local unit=$1 netlist=$2 name=$3 value=$4 file=$5 i outputs=() params
  params=".Cfg(dpf_unit_cfg_pkg::UnitCfg)"
  for ((i = 0; i < ${#fixed[@]}; i += 2)); do
    params+=", .${fixed[i]}(${fixed[i + 1]})"
  done
  [ -n "$variant" ] && params+=", .$variant($value)"
  cp "${netlist%/*}/ports.txt" "$file.ports"
  {
    awk '$1 == "output" {w += $3} END {print "  localparam int OutputWidth = " w ";"}' "$file.ports"
    echo "  logic [OutputWidth-1:0] outputs;"
    echo
    while read -r direction port width; do
      case $port in
        clk_i | rst_ni) ;;
        *)
          if [ "$direction" = input ]; then
            echo "  logic [$width-1:0] $port = '0;"
          else
            echo "  logic [$width-1:0] $port;"
            outputs+=("$port")
          fi
          ;;
      esac
    done < "$file.ports"
    echo
    echo "  assign outputs = {$(IFS=,; echo "${outputs[*]}" | sed 's/,/, /g')};"
    echo
    echo "\`ifdef GLS_RTL"
    echo "  $unit #($params) u_dut ("
    echo "\`else"
    echo "  $name u_dut ("
    echo "\`endif"
    awk '{printf "%s    .%s(%s)", (NR > 1 ? ",\n" : ""), $2, ($2 == "clk_i" ? "clk" : $2)} END {print ""}' "$file.ports"
    echo "  );"
  } > "$file"
}

# Reset from unknown state, netlist in Icarus against the RTL in Verilator
reset_check() {
  local unit=$1 dir=$2 i name value ref seeds run rtl_dir
  for ((i = 0; i < ${#names[@]}; i++)); do
    name=${names[i]}
    value=${values[i]}
    rtl_dir=$dir/reset/$name
    mkdir -p "$rtl_dir"
    write_bench_ports "$unit" "${netlists[i]}" "$name" "$value" "$rtl_dir/tb_gls_ports.svh" || return 1

    # Reference traces of the RTL from zeros, ones and two random states
    echo "gls: $unit reset reference${variant:+ of $variant=$value}"
    if ! limited "$rtl_dir/rtl_build" bash -c 'source dv/verilate.sh; verilate "$@"' _ "$vcmd" tb_gls \
         "$rtl_dir/obj" rtl/dpf_pkg.sv "$dir/dpf_unit_cfg_pkg.sv" "${rtl_files[@]:1}" dv/gls/tb_gls.sv \
         -I"$rtl_dir" +define+GLS_RTL --top-module tb_gls; then
      grep -E '%Error' "$rtl_dir/rtl_build.log" | head -20
      echo "gls: $unit reset reference build failed ($(cause_of "$rtl_dir/rtl_build"))"
      return 1
    fi
    ref=()
    for run in zeros:0:1 ones:1:1 random1:2:1 random2:2:2; do
      IFS=: read -r seeds mode seed <<< "$run"
      if ! limited "$rtl_dir/rtl_$seeds" timeout "$sim_limit" "$rtl_dir/obj/tb_gls" +verilator+rand+reset+$mode \
           +verilator+seed+$seed +verilator+quiet; then
        echo "gls: $unit reset reference run $seeds failed ($(cause_of "$rtl_dir/rtl_$seeds"))"
        return 1
      fi
      ref+=("$rtl_dir/rtl_$seeds.log")
    done

    # Netlist from X
    echo "gls: $unit reset check${variant:+ of $variant=$value}"
    if ! limited "$rtl_dir/gate_build" iverilog -g2012 -o "$rtl_dir/tb_gls.vvp" -I "$rtl_dir" -s tb_gls \
         "${cell_models[@]}" dv/gls/tb_gls.sv "${netlists[i]}" "${macro_models[@]}"; then
      grep -v "sorry: ifnone" "$rtl_dir/gate_build.log" | tail -20
      echo "gls: $unit Icarus build failed ($(cause_of "$rtl_dir/gate_build"))"
      return 1
    fi
    if ! limited "$rtl_dir/gate_run" timeout "$sim_limit" vvp -n "$rtl_dir/tb_gls.vvp"; then
      tail -5 "$rtl_dir/gate_run.log"
      echo "gls: $unit Icarus run failed ($(cause_of "$rtl_dir/gate_run"))"
      return 1
    fi
    if ! python3 "$here/reset_compare.py" "$rtl_dir/tb_gls_ports.svh.ports" "$rtl_dir/gate_run.log" "${ref[@]}" \
         > "$rtl_dir/compare.log" 2>&1; then
      head -30 "$rtl_dir/compare.log"
      echo "gls: $unit reset values differ from the RTL, see $rtl_dir/compare.log"
      return 1
    fi
    tail -1 "$rtl_dir/compare.log"
  done
}

# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------

# Written again after each unit, so that a stopped run leaves the units done
write_report() {
  {
    echo "Build 1 units at gate level, each mapped alone with the rest in RTL. Memory is the largest"
    echo "peak resident size of any step in MB, under a limit of $mem_gb GB. Set bits are the output"
    echo "bits that reset sets in the RTL, of all output bits. Time is in minutes."
    echo
    printf '%-10s %9s %8s %10s %10s %11s %6s  %s\n' Unit Cells Memory Top-level Reset "Set bits" Time Sizes
    printf '%s\n' "${rows[@]}"
  } > "$out/report.txt"
}

# ----------------------------------------------------------------------------
# Units
# ----------------------------------------------------------------------------

mkdir -p "$out"
rows=()
failed=()
skipped=()
for unit in $units; do
  dir=$out/$unit
  rm -rf "$dir"
  mkdir -p "$dir"
  params_of "$unit"
  syn/unit_cfg.sh "${fields[@]}" > "$dir/dpf_unit_cfg_pkg.sv" || fail "$unit: configuration fields unreadable"
  sizes=
  for ((i = 0; i < ${#fields[@]}; i += 2)); do
    sizes+="${sizes:+ }${fields[i]}=${fields[i + 1]}"
  done
  [ -z "$sizes" ] || echo "gls: $unit mapped at its layout sizes, build 1 with $sizes"
  peak_mb=0
  begin=$SECONDS
  smoke_result="not run"
  reset_result="not run"
  stage=
  if ! synthesize "$unit" "$dir"; then
    stage=synthesis
  else
    if [[ " $stages " == *" reset "* ]]; then
      if reset_check "$unit" "$dir"; then reset_result=pass; else reset_result=FAIL; stage="reset check"; fi
    else
      skipped+=("$unit reset check")
    fi
    if [[ " $stages " == *" smoke "* ]]; then
      if smoke "$unit" "$dir"; then smoke_result=pass; else smoke_result=FAIL; stage+="${stage:+, }top-level test"; fi
    else
      skipped+=("$unit top-level test")
    fi
  fi

  # Output bits set by reset, summed over the variants
  set_bits=$(cat "$dir"/reset/*/compare.log 2> /dev/null | awk '/^reset check: [0-9]+ of [0-9]+ output bits/ \
    {n++; a += $3; b += $5} END {if (n) print a "/" b; else print "-"}')
  rows+=("$(printf '%-10s %9s %8s %10s %10s %11s %6s  %s' "$unit" "$unit_cells" "$peak_mb" "$smoke_result" \
    "$reset_result" "$set_bits" "$(((SECONDS - begin) / 60))" "${sizes:-build 1}")")
  if [ -n "$stage" ]; then
    echo "FAIL gls/$unit in $stage"
    failed+=("$unit")
  elif [ "$smoke_result" != pass ] || [ "$reset_result" != pass ]; then
    echo "INCOMPLETE gls/$unit [top-level test $smoke_result, reset check $reset_result]"
  else
    echo "PASS gls/$unit [$unit_cells cells, $peak_mb MB peak, $(((SECONDS - begin) / 60)) min]"
  fi
  write_report
done

cat "$out/report.txt"

(( ${#failed[@]} == 0 )) || fail "${failed[*]} failed"
(( ${#skipped[@]} == 0 )) || fail "not run by GLS_STAGES: $(IFS=,; echo "${skipped[*]}" | sed 's/,/, /g')"
echo "gls: every unit passed"
