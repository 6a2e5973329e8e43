# ============================================================================
# verilate.sh : Verilator build under the calling make's job server
# ============================================================================
# Sourced by the run scripts. usage: verilate "VERILATOR COMMAND" TOP MDIR ARGS...
#
# Verilator runs its C++ build as make -j N, outside the job server of the
# calling make, so the C++ is generated here and built by make directly. That
# make takes its jobs from the job server, or from -j N in the command.
# verilate leaves the CPU time of both steps in verilate_time.
#
# A make word HOT_OPT=LEVEL compiles the evaluation files at LEVEL and the
# rest at OPT_FAST. A file that defines a coroutine holds test processes and
# is not an evaluation file. The evaluation files get a precompiled header of
# their own, because GCC rejects one built at another optimization level.
#
# With VERILATE_BASE naming the folder of a finished build of the same
# command, MDIR starts as a copy of it, and only the generated files whose
# text differs replace their copies, so make compiles again only those and
# the files that include them. A mutant reuses its test build this way.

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
  local hot= makefile file reused changed
  shift 3
  read -ra words <<< "$cmd"
  for word in "${words[@]}"; do
    case $next in
      make) mk+=("$word"); case $word in HOT_OPT=*) hot=${word#HOT_OPT=} ;; esac; next=; continue ;;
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
  if [ -n "${VERILATE_BASE:-}" ]; then
    [ -x "$VERILATE_BASE/$top" ] || { echo "verilate: no finished build in $VERILATE_BASE"; return 1; }
    rm -rf "$mdir" "$mdir.new"
    "${gen[@]}" "$@" -Mdir "$mdir.new" -o "$top"
    status=$?
    if [ $status -eq 0 ]; then
      cp -a "$VERILATE_BASE" "$mdir" || status=1
      reused=0
      changed=0
      for file in "$mdir.new"/*; do
        if cmp -s "$file" "$mdir/${file##*/}"; then
          reused=$((reused + 1))
        else
          cp "$file" "$mdir/" || status=1
          changed=$((changed + 1))
        fi
      done
      # Generated sources that the base has and this build does not
      for file in "$mdir"/V"$top"*.cpp "$mdir"/V"$top"*.h; do
        [ -e "$mdir.new/${file##*/}" ] || rm -f "$file"
      done
      echo "verilate: $changed generated files differ from $VERILATE_BASE, $reused reused"
    fi
    rm -rf "$mdir.new"
  else
    "${gen[@]}" "$@" -Mdir "$mdir" -o "$top"
    status=$?
  fi
  middle=$(child_cpu)
  makefile=V$top.mk
  if [ $status -eq 0 ] && [ -n "$hot" ]; then
    makefile=V${top}_hot.mk
    {
      echo "include V$top.mk"
      printf 'hot_objs :='
      for file in "$mdir"/V"$top"*.cpp; do
        case $file in *__Slow.cpp | *__Syms* | *__ConstPool* | *__main.cpp) continue ;; esac
        grep -q '^VlCoroutine' "$file" || printf ' \\\n  %s' "$(basename "${file%.cpp}").o"
      done
      echo
      echo "\$(hot_objs): private override OPT_FAST := \$(HOT_OPT)"
      echo "\$(hot_objs): private override VK_PCH_I_FAST := -include V${top}__pch.h.hot"
      echo "\$(hot_objs): V${top}__pch.h.hot.gch"
      echo "V${top}__pch.h.hot.gch: V${top}__pch.h"
      printf '\t$(OBJCACHE) $(CXX) $(HOT_OPT) $(CXXFLAGS) $(CPPFLAGS) $(CFG_CXXFLAGS_PCH) $< -o $@\n'
    } > "$mdir/$makefile"
  fi
  [ $status -eq 0 ] && { ${MAKE:-make} -C "$mdir" -f "$makefile" "${mk[@]}"; status=$?; }
  verilate_time="verilate $(seconds $((middle - start))) s, C++ $(seconds $(($(child_cpu) - middle))) s CPU"
  return $status
}
