#!/usr/bin/env bash
# ============================================================================
# run_top.sh : Build the top-level testbench per build and run its tests
# ============================================================================
# usage: run_top.sh BUILD_DIR "VERILATOR FLAGS" "RUN FLAGS" [LIST [BUILD [TEST]]]
# list lines: BUILD NAME [+plusargs]  or  known-fail BUILD NAME [+plusargs]
# BUILD alone builds and runs that build. TEST runs one test on the binary
# built before, and TEST none only builds. A Verilator command with --coverage
# also compiles the cover points of dv/coverage/files.f, and every test of that
# binary writes its coverage data to BUILD_DIR/bBUILD/coverage.
set -u
out=$1; vcmd=$2; rflags=$3
list=${4:-dv/top/tests.txt}
only=${5:-}
test=${6:-}

source "$(dirname "$0")/verilate.sh"

status=0
builds=$(grep -v '^#' "$list" | sed 's/^known-fail //' | awk 'NF {print $1}' | sort -u)
[ -n "$only" ] && builds=$only
for b in $builds; do
  mkdir -p "$out/b$b"
  cover=()
  unset COVERAGE_DIR
  if [ -z "$test" ] || [ "$test" = none ]; then
    rm -rf "$out/b$b/coverage"
    case "$vcmd" in
      *--coverage*) mkdir -p "$out/b$b/coverage"; cover=(-f dv/coverage/files.f) ;;
    esac
    grep -v '^#' "$list" | awk -v b="$b" '($1 == b) {$1 = ""; print} ($1 == "known-fail" && $2 == b) {$2 = ""; print}' \
      > "$out/b$b/tests.txt"
    begin=$SECONDS
    if ! verilate "$vcmd" tb_top "$out/b$b/obj" -f rtl/dpf.f -f dv/top/files.f "${cover[@]}" --top-module tb_top \
         -GBuild="$b" > "$out/b$b/build.log" 2>&1; then
      tail -40 "$out/b$b/build.log"; echo "FAIL top build $b"; status=1; continue
    fi
    echo "BUILT top-b$b [$verilate_time, $((SECONDS - begin)) s]"
    [ "$test" = none ] && continue
  fi
  [ -d "$out/b$b/coverage" ] && export COVERAGE_DIR="$out/b$b/coverage"
  "$(dirname "$0")/run_list.sh" "$out/b$b/tests.txt" "$out/b$b/obj/tb_top" "$out/b$b" "$rflags" "top-b$b" $test \
    || status=1
done
exit $status
