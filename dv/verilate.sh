# ============================================================================
# verilate.sh : Verilator build under the calling make's job server
# ============================================================================
# Sourced by the run scripts. usage: verilate "VERILATOR COMMAND" TOP MDIR ARGS...
#
# Verilator runs its C++ build as make -j N, outside the job server of the
# calling make, so the C++ is generated here and built by make directly. That
# make takes its jobs from the job server, or from -j N in the command.
# verilate leaves the CPU time of both steps in verilate_time.

# CPU time of the finished child processes of this shell, in hundredths of a second
child_cpu() {
  local stat fields
  read -r stat < /proc/$$/stat
  read -ra fields <<< "${stat##*) }"
  echo $(((fields[13] + fields[14]) * 100 / $(getconf CLK_TCK)))
}

# Hundredths of a second as seconds with one decimal
seconds() {
  printf '%d.%d' $(($1 / 100)) $(($1 % 100 / 10))
}

verilate() {
  local cmd=$1 top=$2 mdir=$3 words word next= build=0 gen=() mk=() start middle status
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
  start=$(child_cpu)
  if [ $build -eq 0 ]; then
    "${words[@]}" "$@" -Mdir "$mdir" -o "$top"
    status=$?
    verilate_time="verilate $(seconds $(($(child_cpu) - start))) s CPU"
    return $status
  fi
  "${gen[@]}" "$@" -Mdir "$mdir" -o "$top"
  status=$?
  middle=$(child_cpu)
  [ $status -eq 0 ] && { ${MAKE:-make} -C "$mdir" -f "V$top.mk" "${mk[@]}"; status=$?; }
  verilate_time="verilate $(seconds $((middle - start))) s, C++ $(seconds $(($(child_cpu) - middle))) s CPU"
  return $status
}
