#!/usr/bin/env bash
# ============================================================================
# run_list.sh : Run a test list against one simulator binary
# ============================================================================
# usage: run_list.sh LIST BINARY OUT_DIR "RUN FLAGS" LABEL [TEST]
# A test passes only when the binary exits 0 and its last line is TEST PASSED.
# TEST runs that entry alone. Every verdict is also left in OUT_DIR/TEST.result.
# With COVERAGE_DIR set, each test writes its coverage data to COVERAGE_DIR/TEST.dat.
set -u
list=$1; bin=$2; out=$3; rflags=$4; label=$5; only=${6:-}
source "$(dirname "$0")/verilate.sh"
fails=0; known=0; ran=0
while read -r first rest; do
  [ -z "$first" ] && continue
  case "$first" in \#*) continue;; esac
  expect=pass
  if [ "$first" = known-fail ]; then expect=fail; read -r first rest <<< "$rest"; fi
  name=$first
  [ -n "$only" ] && [ "$name" != "$only" ] && continue
  log="$out/$name.log"
  ran=$((ran + 1))
  cov=()
  if [ -n "${COVERAGE_DIR:-}" ]; then
    rm -f "$COVERAGE_DIR/$name.dat"
    cov=("+verilator+coverage+file+$COVERAGE_DIR/$name.dat")
  fi
  start=$(child_cpu)
  begin=$SECONDS
  # shellcheck disable=SC2086
  timeout "${TEST_TIMEOUT:-900}" "$bin" $rflags +TEST=$name $rest "${cov[@]}" > "$log" 2>&1
  rc=$?
  took="$(seconds $(($(child_cpu) - start))) s CPU, $((SECONDS - begin)) s"
  if [ $rc -eq 0 ] && [ "$(tail -n 1 "$log")" = "TEST PASSED" ]; then ok=1; else ok=0; fi
  if [ $ok -eq 1 ] && [ $expect = pass ]; then
    verdict="PASS $label/$name"
  elif [ $ok -eq 1 ]; then
    verdict="PASS $label/$name (listed as a known failure)"
  elif [ $expect = fail ]; then
    verdict="KNOWN-FAIL $label/$name (rc $rc, see $log)"; known=$((known + 1))
  else
    verdict="FAIL $label/$name (rc $rc)"; fails=$((fails + 1))
  fi
  echo "$verdict [$took]"
  [ $ok -eq 0 ] && [ $expect = pass ] && tail -15 "$log"
  echo "$verdict" > "$out/$name.result"
done < "$list"
if [ -n "$only" ]; then
  [ $ran -gt 0 ] || { echo "FAIL $label/$only: not in $list"; exit 1; }
  exit $((fails > 0))
fi
[ $ran -gt 0 ] || { echo "FAIL $label: empty test list"; exit 1; }
echo "$label: $ran run, $fails failed, $known known failures"
[ $fails -eq 0 ]
