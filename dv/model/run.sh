#!/usr/bin/env bash
# ============================================================================
# run.sh : Build and check every Murphi model with rumur
# ============================================================================
# usage: dv/model/run.sh [BUILD_DIR]
set -euo pipefail
here=$(cd "$(dirname "$0")" && pwd)
out=${1:-$here/../../build/model}
limit=300
mkdir -p "$out"
command -v rumur > /dev/null || { echo "FAIL model: rumur not found"; exit 1; }
fails=0
for model in "$here"/*.m; do
  name=$(basename "$model" .m)
  if ! rumur --threads 2 --output "$out/$name.c" "$model" > "$out/$name.rumur.log" 2>&1 ||
     ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread > "$out/$name.cc.log" 2>&1; then
    echo "FAIL model $name: build"; fails=$((fails + 1)); continue
  fi
  rc=0
  timeout "$limit" "$out/$name" > "$out/$name.log" 2>&1 || rc=$?
  if [ $rc -eq 0 ] && grep -q "No error found" "$out/$name.log"; then
    echo "PASS model $name: $(grep -E '^\s*[0-9]+ states' "$out/$name.log" | sed 's/^\s*//')"
  elif [ $rc -eq 124 ]; then
    echo "FAIL model $name: did not finish in $limit s"; fails=$((fails + 1))
  else
    echo "FAIL model $name (rc $rc, see $out/$name.log)"; fails=$((fails + 1))
  fi
done
[ $fails -eq 0 ]
