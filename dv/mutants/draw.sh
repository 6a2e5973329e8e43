#!/usr/bin/env bash
# ============================================================================
# draw.sh : Draw mutant lines and append them to the table
# ============================================================================
# usage: draw.sh SEED_NAME [CONTROL_COUNT [DATAPATH_COUNT]]
set -euo pipefail
cd "$(dirname "$0")/../.."
seed=$1
declare -A count=([control]=${2:-15} [datapath]=${3:-${2:-15}})
table=dv/mutants/mutants.tsv
here=dv/mutants

# Repeatable random stream from the seed name
seeded() {
  openssl enc -aes-256-ctr -md sha256 -pass pass:"$seed" -nosalt < /dev/zero 2> /dev/null
}

# Units in the working tree, without the package and the wrappers
units=$(ls rtl/dpf_*.sv | grep -vE '^rtl/dpf_(pkg|ram_.*|sync_.*)\.sv$')

# Lines already in the table are never drawn again
tmp=$(mktemp -d)
trap 'rm -rf "$tmp"' EXIT
if [ ! -s "$table" ]; then
  cat > "$table" << 'END'
# Deliberate test bugs. run.sh applies each row to a copy of rtl/, never to
# the product. A row leaves the table only when it does not build or its line
# is gone, and later draws only add rows. draw.sh generates the rows, and
# the test and waiver columns are filled in from runs of run.sh.
# Test - means no catching test yet; gone marks a row whose line is gone.
# id	file	old	new	kind	operator	test	waiver
END
fi
awk -F'\t' '!/^#/ && NF {print $2 "\t" $3}' "$table" | sort > "$tmp/taken"
# shellcheck disable=SC2086
"$here/faults.py" lines $units > "$tmp/all"
awk -F'\t' 'FILENAME == ARGV[1] {taken[$0]; next} !(($1 "\t" $3) in taken)' "$tmp/taken" "$tmp/all" \
  > "$tmp/free"

# Draw per kind
next_id=$(awk -F'\t' '!/^#/ && NF {n = $1} END {print n + 1}' "$table")
first=$next_id
for kind in control datapath; do
  [ "${count[$kind]}" -gt 0 ] || continue
  awk -F'\t' -v k="$kind" '$2 == k' "$tmp/free" | shuf -n "${count[$kind]}" --random-source=<(seeded) \
    > "$tmp/$kind"
  [ "$(wc -l < "$tmp/$kind")" -eq "${count[$kind]}" ] || { echo "draw: too few $kind lines"; exit 1; }
  row=0
  while IFS=$'\t' read -r file _ old; do
    IFS=$'\t' read -r op new < <("$here/faults.py" fault "$row" "$kind" "$old")
    printf '%d\t%s\t%s\t%s\t%s\t%s\t-\t-\n' "$next_id" "$file" "$old" "$new" "$kind" "$op" >> "$table"
    next_id=$((next_id + 1)); row=$((row + 1))
  done < "$tmp/$kind"
done
dirty=
[ -z "$(git status --porcelain rtl/)" ] || dirty=" with uncommitted rtl/ changes"
echo "# draw $seed: rows $first to $((next_id - 1)) from the working tree on HEAD $(git rev-parse --short HEAD)$dirty" \
  >> "$table"
