#!/usr/bin/env bash
# Proves a surviving mutant equivalent to the original module with Yosys's equivalence checker
#   scripts/mutant_equiv.sh TABLE FILE_LIST ID
set -euo pipefail
[ $# -eq 3 ] || { echo "usage: scripts/mutant_equiv.sh TABLE FILE_LIST ID" >&2; exit 2; }
table=$1 file_list=$2 id=$3
root=$PWD
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# Mutated copy of the sources
mkdir -p "$work/tree"
tar --exclude=./build --exclude=./.git --exclude=./.venv -cf - . | tar -C "$work/tree" -xf -
python3 scripts/mutants.py --table "$table" apply --root "$work/tree" "$id"
file=$(awk -F'\t' -v id="$id" '$1 == id { print $3 }' "$table")
module=$(sed -n 's/^module \([a-zA-Z0-9_]*\).*/\1/p' "$file" | head -n 1)
packages=$(grep '/pkg/.*\.sv$' "$file_list" | tr '\n' ' ')

# Gold and gate side by side, then an inductive equivalence proof of every output and register
cat > "$work/equiv.ys" <<SCRIPT
read_slang $(for p in $packages; do echo -n "$root/$p "; done) $root/$file --top $module
rename $module gold
read_slang $(for p in $packages; do echo -n "$work/tree/$p "; done) $work/tree/$file --top $module
rename $module gate
proc
opt_clean
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct
equiv_status -assert
SCRIPT
if yosys -q -l "$work/equiv.log" "$work/equiv.ys" > /dev/null 2>&1; then
  grep "Of those cells" "$work/equiv.log" | tail -n 1
  echo "$id: proved equivalent ($module)"
else
  grep -E "Of those cells|ERROR" "$work/equiv.log" | tail -n 2
  echo "$id: NOT proved equivalent ($module)"
  exit 1
fi
