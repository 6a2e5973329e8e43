# ============================================================================
# verilate.sh : Verilator build under the calling make's job server
# ============================================================================
# Sourced by the run scripts. usage: verilate "VERILATOR COMMAND" TOP MDIR ARGS...
#
# Verilator runs its C++ build as make -j N, outside the job server of the
# calling make, so the C++ is generated here and built by make directly. That
# make takes its jobs from the job server, or from -j N in the command.
verilate() {
  local cmd=$1 top=$2 mdir=$3 words word next= build=0 gen=() mk=()
  shift 3
  read -ra words <<< "$cmd"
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
