#!/usr/bin/env bash
# ============================================================================
# run.sh : Apply one mutant to a copy and run its tests
# ============================================================================
# usage: run.sh ID "VERILATOR FLAGS" "RUN FLAGS" [TESTS]
# TESTS is unit/UNIT/NAME, top/BUILD/NAME, or unit/UNIT or top/BUILD for the
# whole list. It defaults to the row's catching test.
# Exit 0 when every test run kills the mutant, or it survives a waived row.
# STOP_AT_KILL=1 stops a list at its first kill. The copies are placed under
# BUILD (default build). With MUTANT_BASE naming the folder of the unmutated
# test build, made with the same command, the mutant starts from a copy of it.
set -u
cd "$(dirname "$0")/../.."
root=$PWD
source dv/verilate.sh
id=$1; vcmd=$2; rflags=$3
row=$(awk -F'\t' -v id="$id" '!/^#/ && $1 == id' dv/mutants/mutants.tsv)
[ -n "$row" ] || { echo "NO ROW $id"; exit 1; }
IFS=$'\t' read -r _ file old new kind _ test waiver <<< "$row"
tests=${4:-$test}
[ "$tests" != gone ] || { echo "LINE GONE $id: the row has left the table"; exit 1; }
[ "$tests" != - ] || { echo "NO TEST $id: the row has no catching test"; exit 1; }
out=${BUILD:-build}/mutants/$id/$(echo "$tests" | tr / _)

# Mutated copy of rtl/
rm -rf "$out"
mkdir -p "$out"
cp -r rtl "$out/rtl"
ln -s "$root/dv" "$out/dv"
if ! OLD="$old" NEW="$new" awk '
    { line = $0; gsub(/^[ \t]+|[ \t]+$/, "", line) }
    line == ENVIRON["OLD"] { hits++; sub(/[^ \t].*$/, ""); $0 = $0 ENVIRON["NEW"] }
    { print }
    END { exit hits != 1 }' "$root/$file" > "$out/$file"; then
  echo "LINE GONE $id $file: the old text is not in the file exactly once"; exit 1
fi
cd "$out"

# Build
begin=$SECONDS
case $tests in
  unit/*)
    unit=$(echo "$tests" | cut -d/ -f2)
    list=dv/unit/$unit/tests.txt
    extra=()
    [ -f "dv/unit/$unit/files.f" ] && extra=(-f "dv/unit/$unit/files.f")
    top=tb_$unit
    VERILATE_BASE=${MUTANT_BASE:-} verilate "$vcmd" $top obj -f rtl/dpf.f "${extra[@]}" --top-module $top \
      > build.log 2>&1
    ;;
  top/*)
    build=$(echo "$tests" | cut -d/ -f2)
    list=build.list
    awk -v b="$build" '$1 == b {$1 = ""; print}' "$root/dv/top/tests.txt" > $list
    top=tb_top
    cover=()
    case "$vcmd" in
      *--coverage*) cover=(-f dv/coverage/files.f) ;;
    esac
    VERILATE_BASE=${MUTANT_BASE:-} verilate "$vcmd" $top obj -f rtl/dpf.f -f dv/top/files.f "${cover[@]}" \
      --top-module $top -GBuild="$build" > build.log 2>&1
    ;;
  *) echo "NO TEST $id: $tests"; exit 1 ;;
esac
[ $? -eq 0 ] && [ -x "obj/$top" ] || { echo "NO BUILD $id: see $out/build.log"; exit 1; }
built="$verilate_time, $((SECONDS - begin)) s"

# Run the chosen tests one at a time
name=$(echo "$tests" | cut -d/ -f3)
grep -v '^#' "$list" | awk -v n="$name" 'NF && $1 != "known-fail" && (n == "" || $1 == n)' \
  > run.list
[ -s run.list ] || { echo "NO TEST $id: $tests is not in $list"; exit 1; }
status=0
while read -r test_name rest; do
  echo "$test_name $rest" > one.list
  start=$(child_cpu)
  TEST_TIMEOUT=${TEST_TIMEOUT:-600} "$root/dv/run_list.sh" one.list "obj/$top" . "$rflags" "$id" \
    > one.out 2>&1
  took=$(seconds $(($(child_cpu) - start)))
  log=$test_name.log
  where=${tests%/"$name"}/$test_name
  if grep -q "^PASS" one.out; then
    result=SURVIVED
  elif grep -q "(rc 124)" one.out; then
    result=TIME-OUT
  elif grep -qE '%(Error|Fatal)|TEST FAILED' "$log"; then
    result=KILLED
  else
    result=NO-RESULT
  fi
  evidence=$(grep -m1 -E '%(Error|Fatal)|TEST FAILED' "$log")
  echo "$result $id $where [build $built, run $took s CPU] ${evidence:0:100}"
  if [ "$result" = SURVIVED ] && [ "$waiver" != - ]; then
    echo "WAIVED $id: $waiver"
  elif [ "$result" != KILLED ]; then
    status=1
  fi
  [ "$result" = KILLED ] && [ -n "${STOP_AT_KILL:-}" ] && break
done < run.list
exit $status
