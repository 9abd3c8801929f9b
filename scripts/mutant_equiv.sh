#!/usr/bin/env bash
# Proves a surviving mutant equivalent to the original design at a unit's ports with eqy
#   scripts/mutant_equiv.sh [-w WORK_DIR] [-T SECONDS] TABLE FILE_LIST ID
set -euo pipefail

usage() {
  echo "usage: scripts/mutant_equiv.sh [-w WORK_DIR] [-T SECONDS] TABLE FILE_LIST ID" >&2
  exit 2
}

work=
limit=900
while getopts "w:T:h" option; do
  case $option in
    w) work=$OPTARG ;;
    T) limit=$OPTARG ;;
    *) usage ;;
  esac
done
shift $((OPTIND - 1))
[ $# -eq 3 ] || usage
table=$1 file_list=$2 id=$3
[ -f scripts/mutants.py ] || { echo "run from the repository root" >&2; exit 2; }
root=$PWD
setup=$(dirname "$table")/equiv/$id.eqy
[ -f "$setup" ] || { echo "$id: NOT proved equivalent, no proof setup $setup"; exit 1; }
command -v eqy > /dev/null || { echo "$id: NOT proved equivalent, eqy is missing"; exit 1; }

if [ -z "$work" ]; then
  work=$(mktemp -d)
  trap 'rm -rf "$work"' EXIT
else
  rm -rf "$work"
  mkdir -p "$work"
  work=$(cd "$work" && pwd)
fi

# Mutated copy of the sources
mkdir -p "$work/tree"
tar --exclude=./build --exclude=./.git --exclude=./.venv -cf - . | tar -C "$work/tree" -xf -
python3 scripts/mutants.py --table "$table" apply --root "$work/tree" "$id" > "$work/apply.log" 2>&1 \
  || { cat "$work/apply.log"; echo "$id: NOT proved equivalent, the mutant does not apply"; exit 1; }

# The setup's design section names the top and its parameters, and can name its own file lists,
# clock, reset and reset length
design_value() {
  awk -v key="$1" '/^\[/ { inside = ($0 ~ /^\[design\]/); next }
    inside && $1 == key { $1 = ""; sub(/^ /, ""); print }' "$setup"
}
top=$(design_value top)
[ -n "$top" ] || { echo "$id: NOT proved equivalent, $setup names no top"; exit 1; }
parameters=$(design_value parameter | sed 's/^/-G /' | tr '\n' ' ')
lists=$(design_value files)
lists=${lists:-$file_list}
clock=$(design_value clock)
reset=$(design_value reset)
cycles=$(design_value reset_cycles)

# Gold reads the tree as it is, gate the mutated copy, both by absolute paths
for side in gold gate; do
  base=$root
  [ $side = gate ] && base=$work/tree
  for list in $lists; do
    case $list in
      *.f) grep -v -E '^\s*(#|//|$)' "$list" ;;
      *) echo "$list" ;;
    esac
  done | sed "s|^|$base/|" > "$work/$side.f"
done

# Both sides start from the state their own reset leaves, so a changed reset value is seen. The
# registers that no reset reaches start at 0 on both sides. Without that the two-valued proof would
# let a matched data register start differently in gold and gate. A matched register is a free
# input to every other partition, so this only narrows a register that a setup leaves unmatched.
# Undefined constants and start bits become 0 on both sides, because the two-valued solvers
# cannot read them.
# Only ports and register outputs keep their names, so that eqy cuts the design at registers and
# does not make a partition of every named net.
{
  for side in gold gate; do
    echo "[$side]"
    echo "read_slang -D SYNTHESIS -f $work/$side.f --top $top $parameters"
    echo "hierarchy -top $top"
    echo "proc"
    echo "async2sync"
    echo "sim -clock ${clock:-i_clk} -resetn ${reset:-i_rst_n} -rstlen ${cycles:-4} -n ${cycles:-4} -w"
    echo "sim -clock ${clock:-i_clk} -zinit -n 0 -w"
    echo "flatten"
    echo "memory -nomap"
    echo "memory_map"
    echo "opt_clean"
    echo "rename -hide w:* x:* t:*ff* %co:+[Q] w:* %i %u %d"
    echo "opt_clean -purge"
    echo "setundef -undriven -init -zero"
    echo
  done
  awk '/^\[/ { skip = ($0 ~ /^\[design\]/) } !skip' "$setup"
} > "$work/$id.eqy"

# eqy exits 0 only when every partition is proved, and its log must end in PASS as well
start=$(date +%s)
status=0
(cd "$work" && timeout "$limit" eqy -f -j 1 -d "$work/eqy" "$id.eqy") > "$work/eqy.log" 2>&1 \
  || status=$?
seconds=$(($(date +%s) - start))
partitions=$(grep -c "Successfully proved equivalence of partition" "$work/eqy.log" || true)
if [ $status -eq 0 ] && grep -q "DONE (PASS" "$work/eqy.log"; then
  echo "$id: proved equivalent at $top, $partitions partitions in $seconds s"
else
  grep -E "ERROR|Failed to prove|Could not prove|DONE" "$work/eqy.log" | sed 's/^.*\] //' | tail -n 5
  echo "$id: NOT proved equivalent at $top after $seconds s, see $work/eqy.log"
  if [ $status -eq 124 ]; then
    echo "$id: time-out after $limit s"
    exit 124
  fi
  exit 1
fi
