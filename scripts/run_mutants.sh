#!/usr/bin/env bash
# Runs the mutant table rows of the active units, each on its own copy of the tree
set -uo pipefail

usage() {
  echo "usage: scripts/run_mutants.sh [-t TABLE] [-f FILE_LIST] [-w WORK_DIR] [-j JOBS]" \
    "[-T SECONDS] [-i ID]... UNIT..." >&2
  exit 2
}

table=dv/mutants/mutants.tsv
file_list=rtl/pl_lbist.f
work=build/mutants
jobs=1
limit=1800
only=()
while getopts "t:f:w:j:T:i:h" option; do
  case $option in
    t) table=$OPTARG ;;
    f) file_list=$OPTARG ;;
    w) work=$OPTARG ;;
    j) jobs=$OPTARG ;;
    T) limit=$OPTARG ;;
    i) only+=("$OPTARG") ;;
    *) usage ;;
  esac
done
shift $((OPTIND - 1))
[ $# -gt 0 ] || usage
[ -f scripts/mutants.py ] || { echo "run from the repository root" >&2; exit 2; }
[ -f "$table" ] || { echo "no mutant table $table" >&2; exit 1; }

root=$PWD
mkdir -p "$work"
work=$(cd "$work" && pwd)
table=$(realpath "$table")
python=$(command -v python3)

# Rows of the active units
listing=$("$python" scripts/mutants.py --table "$table" rows "$@") \
  || { echo "cannot read $table" >&2; exit 1; }
rows=()
[ -n "$listing" ] && mapfile -t rows <<< "$listing"
if [ ${#only[@]} -gt 0 ]; then
  selected=()
  for row in "${rows[@]}"; do
    for id in "${only[@]}"; do
      [ "${row%%$'\t'*}" = "$id" ] && selected+=("$row")
    done
  done
  rows=("${selected[@]}")
fi
if [ ${#rows[@]} -eq 0 ]; then
  echo "no mutants of units $* in $table"
  exit 1
fi

# Targets with the most rows start first, so that their rebuilds do not all land at the end
mapfile -t rows < <(printf '%s\n' "${rows[@]}" |
  awk -F'\t' '{ count[$4]++; line[NR] = $0; target[NR] = $4 }
    END { for (i = 1; i <= NR; i++) printf "%d\t%d\t%s\n", count[target[i]], i, line[i] }' |
  sort -t $'\t' -k1,1nr -k2,2n | cut -f3-)

# A row whose waiver ends in "proved by eqy" is proved equivalent during the run instead of tested,
# and only the other waivers count toward the limit
proof_claim='proved by eqy$'
waivers=$("$python" scripts/mutants.py --table "$table" rows |
  awk -F'\t' -v claim="$proof_claim" '$5 != "" && $5 !~ claim' | wc -l)
if [ "$waivers" -gt 2 ]; then
  echo "$waivers waived mutants in $table, at most 2 are allowed"
  exit 1
fi

copy_tree() {
  rm -rf "$2"
  mkdir -p "$2"
  tar -C "$1" --exclude=./build --exclude=./.git --exclude=./.venv -cf - . | tar -C "$2" -xf -
  [ -d "$1/.venv" ] && ln -s "$1/.venv" "$2/.venv"
  return 0
}

run_target() {
  (cd "$1" && timeout "$limit" make --no-print-directory "$2" BUILD=build) > "$3" 2>&1
}

# Unmutated tests first, or every mutant would look killed
run_baseline() {
  copy_tree "$root" "$work/baseline_$1"
  if run_target "$work/baseline_$1" "$1" "$work/baseline_$1.log"; then
    echo "baseline $1 passed"
  else
    echo "baseline $1 FAILED, see $work/baseline_$1.log"
  fi
  rm -rf "$work/baseline_$1"
}
export -f copy_tree run_target run_baseline
export root work limit
baselines=$(printf '%s\n' "${rows[@]}" | awk -F'\t' -v claim="$proof_claim" '$5 !~ claim' |
  cut -f4 | sort -u | xargs -P "$jobs" -I{} bash -c 'run_baseline "$@"' run_baseline {})
[ -n "$baselines" ] && echo "$baselines"
if echo "$baselines" | grep -q FAILED; then
  echo "mutant run FAILED"
  exit 1
fi

run_one() {
  local id=$1 unit=$2 file=$3 target=$4 waiver=$5
  local tree=$work/$id log=$work/$id.log result
  copy_tree "$root" "$tree"
  "$python" "$root/scripts/mutants.py" --table "$table" apply --root "$tree" "$id" > "$log" 2>&1
  case $? in
    0) ;;
    3) result="stale" ;;
    *) result="error" ;;
  esac
  if [ -z "${result:-}" ]; then
    packages=$(grep '/pkg/.*\.sv$' "$tree/$file_list")
    if ! (cd "$tree" && slang -q --ignore-unknown-modules $packages "$file") >> "$log" 2>&1; then
      result="build-error"
    elif [[ $waiver =~ $proof_claim ]]; then
      (cd "$root" && scripts/mutant_equiv.sh -w "$work/$id.eqy" -T "$limit" "$table" "$file_list" \
        "$id") >> "$log" 2>&1
      case $? in
        0) result="proved"; rm -rf "$work/$id.eqy" ;;
        124) result="timeout" ;;
        *) result="not-proved" ;;
      esac
    else
      run_target "$tree" "$target" "$log.run"
      rc=$?
      cat "$log.run" >> "$log"
      if grep -q "FAILED (build)" "$log.run"; then
        result="build-error"
      elif [ $rc -eq 0 ]; then
        result="survived"
        [ -n "$waiver" ] && result="waived"
      elif [ $rc -eq 124 ]; then
        # A wall-clock time-out is no kill; the testbench's own cycle watchdog is one
        result="timeout"
      else
        result="killed"
      fi
      rm -f "$log.run"
    fi
  fi
  rm -rf "$tree"
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$file" "$target" "$result"
}
export -f run_one
export table python file_list proof_claim

# Five fields a row, one argument each
printf '%s\n' "${rows[@]}" | tr '\t' '\n' |
  xargs -d '\n' -n 5 -P "$jobs" bash -c 'run_one "$@"' run_one | sort > "$work/results.tsv"
cat "$work/results.tsv"

# Any survivor, failed proof, stale row or build error fails the run
killed=$(grep -c -P '\tkilled$' "$work/results.tsv")
proved=$(grep -c -P '\tproved$' "$work/results.tsv")
problems=$(grep -c -v -P '\t(killed|proved|waived)$' "$work/results.tsv")
[ "$proved" -gt 0 ] && echo "$proved of ${#rows[@]} mutants proved equivalent by eqy"
echo "$killed of ${#rows[@]} mutants killed, $problems survived, stale or not built"
if [ "$problems" -ne 0 ] || [ "$(wc -l < "$work/results.tsv")" -ne ${#rows[@]} ]; then
  echo "mutant run FAILED"
  exit 1
fi
echo "mutant run passed"
