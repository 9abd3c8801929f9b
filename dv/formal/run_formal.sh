#!/usr/bin/env bash
# Run one SymbiYosys task and print its result, exit non-zero unless it passed
#   run_formal.sh <sby file> <task> <work directory>
# Exit 1 for a counterexample, 2 for any other failure.
set -u

sby_dir=$(cd "$(dirname "$1")" && pwd)
sby_file=$sby_dir/$(basename "$1")
task=$2
mkdir -p "$(dirname "$3")"
work=$(cd "$(dirname "$3")" && pwd)/$(basename "$3")

# The file lists in the sby files are relative to their own folder
export TMPDIR=/tmp
(cd "$sby_dir" && sby -f "$sby_file" -d "$work" "$task") > "$work.log" 2>&1
log=$work/logfile.txt

if [ -f "$log" ] && grep -q "DONE (PASS" "$log"; then
  case $task in
    *_prove) echo "$task: proved" ;;
    *_bmc)
      depth=$(sed -n 's/^\(bmc: *\)\{0,1\}depth *\([0-9]*\).*/\2/p' "$sby_file" | head -n 1)
      echo "$task: bounded, depth $depth" ;;
    *_cover) echo "$task: every cover point reached" ;;
    *) echo "$task: passed" ;;
  esac
  exit 0
fi

# Anything else is a failure, including an error, a time-out and an undecided induction
status=$( [ -f "$log" ] && grep -o "DONE (.*" "$log" | tail -n 1 )
echo "$task: FAILED (${status:-no result, see $work.log})"
[ -f "$log" ] && grep -E "failed assertion|unreached cover|Temporal induction failed|asserted in frame" "$log" \
  | sed 's/^.*summary: *//; s/^.*engine_0: *//' | sort -u | head -n 8

# A counterexample, also when abc found it and only the trace conversion failed
if [ -f "$log" ] && { grep -q "counterexample trace \[basecase\]\|counterexample trace:" "$log" \
    || grep -q "engine_0 (abc bmc3) returned FAIL" "$log"; }; then
  exit 1
fi
exit 2
