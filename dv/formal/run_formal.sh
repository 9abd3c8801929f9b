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
start=$(date +%s)
(cd "$sby_dir" && sby -f "$sby_file" -d "$work" "$task") > "$work.log" 2>&1
seconds=$(($(date +%s) - start))
log=$work/logfile.txt
status=$( [ -f "$log" ] && grep -o "DONE (.*" "$log" | tail -n 1 )

# Depth of the task, from the options that sby resolved for it
depth=$( [ -f "$work/config.sby" ] && sed -n 's/^depth *\([0-9]*\).*/\1/p' "$work/config.sby" | head -n 1)

# Frames that a bounded run checked, from abc's closing line or the last step of smtbmc
reached() {
  local frames
  frames=$(grep -ho "No output asserted in [0-9]* frames" "$work"/engine_*/logfile.txt 2>/dev/null \
    | grep -o "[0-9]*" | sort -n | tail -n 1)
  if [ -z "$frames" ]; then
    frames=$(grep -ho "Checking assertions in step [0-9]*" "$work"/engine_*/logfile.txt 2>/dev/null \
      | grep -o "[0-9]*$" | sort -n | tail -n 1)
    [ -n "$frames" ] && frames=$((frames + 1))
  fi
  echo "${frames:-0}"
}

# A reach task asserts that its events never all happen in one run, so it passes with a
# counterexample within its depth. The trace itself is not needed and may fail to convert.
if [[ $task == *_reach ]]; then
  frame=$(grep -ho "was asserted in frame [0-9]*" "$work"/engine_*/logfile.txt 2>/dev/null \
    | grep -o "[0-9]*$" | sort -n | head -n 1)
  if grep -q "engine_[0-9]* (abc bmc3) returned FAIL" "$log" 2>/dev/null && [ -n "$frame" ] \
      && [ -n "$depth" ] && [ "$frame" -lt "$depth" ]; then
    echo "$task: every event reached by frame $frame of $depth (${seconds} s)"
    exit 0
  fi
  echo "$task: FAILED (events not all reached within ${depth:-no stated} frames, ${status:-no result}, ${seconds} s)"
  exit 2
fi

if [[ $status == "DONE (PASS"* ]]; then
  case $task in
    *_prove)
      if grep -q "Temporal induction successful\|Property proved\|engine_[0-9]* (abc pdr) returned pass" \
          "$log" "$work"/engine_*/logfile.txt 2>/dev/null; then
        echo "$task: proved (${seconds} s)"
        exit 0
      fi
      echo "$task: FAILED (PASS without an induction result, see $log)"
      exit 2
      ;;
    *_bmc)
      frames=$(reached)
      if [ -n "$depth" ] && [ "$frames" -ge "$depth" ]; then
        echo "$task: bounded, depth $depth (${seconds} s)"
        exit 0
      fi
      echo "$task: FAILED (reached ${frames} of ${depth:-no stated} frames)"
      exit 2
      ;;
    *_cover)
      echo "$task: every cover point reached (${seconds} s)"
      exit 0
      ;;
  esac
  echo "$task: FAILED (task name ends in neither _prove, _bmc, _cover nor _reach)"
  exit 2
fi

# Anything else is a failure, including an error, a time-out and an undecided induction
echo "$task: FAILED (${status:-no result, see $work.log}, ${seconds} s)"
[ -f "$log" ] && grep -E "failed assertion|unreached cover|Temporal induction failed|asserted in frame" "$log" \
  | sed 's/^.*summary: *//; s/^.*engine_0: *//' | sort -u | head -n 8

# A counterexample, also when abc found it and only the trace conversion failed
if [ -f "$log" ] && { grep -q "counterexample trace \[basecase\]\|counterexample trace:" "$log" \
    || grep -q "engine_[0-9]* (abc [a-z0-9]*) returned FAIL" "$log"; }; then
  exit 1
fi
exit 2
