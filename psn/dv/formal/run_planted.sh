#!/usr/bin/env bash
# Apply each planted bug of planted.txt to a copy of the tree and check that its proof fails
#   run_planted.sh <work directory>
set -u

root=$(cd "$(dirname "$0")/../../.." && pwd)
work=$1
missed=0

# A failed induction shows a bug only where the same task proves on the unchanged tree, so each
# such task is run once without the bug
declare -A reference
proves_unchanged() {
  local key=$1.$2
  if [ -z "${reference[$key]:-}" ]; then
    "$root/dv/formal/run_formal.sh" "$root/psn/dv/formal/$1.sby" "$2" "$work/unchanged/$key" \
      > /dev/null
    reference[$key]=$?
  fi
  [ "${reference[$key]}" -eq 0 ]
}

while IFS='|' read -r name sby task file expression; do
  name=$(echo "$name" | xargs)
  case $name in '' | '#'*) continue ;; esac
  sby=$(echo "$sby" | xargs)
  task=$(echo "$task" | xargs)
  file=$(echo "$file" | xargs)
  expression=$(echo "$expression" | sed 's/^ *//; s/ *$//')

  copy=$work/$name
  rm -rf "$copy"
  mkdir -p "$copy/rtl" "$copy/psn/dv" "$copy/dv"
  cp -r "$root/rtl/wrap" "$copy/rtl/wrap"
  cp -r "$root/psn/rtl" "$copy/psn/rtl"
  cp -r "$root/psn/dv/formal" "$copy/psn/dv/formal"
  cp -r "$root/dv/formal" "$copy/dv/formal"
  # The file may be a pattern, so that a unit split over several files needs no new line
  changed=0
  for target in "$copy"/$file; do
    [ -f "$target" ] || continue
    original=$root/${target#"$copy"/}
    sed -i -e "$expression" "$target"
    cmp -s "$original" "$target" || changed=1
  done
  if [ $changed -eq 0 ]; then
    echo "planted $name: NOT APPLIED (the sed expression matched nothing in $file)"
    missed=1
    continue
  fi

  result=$("$copy/dv/formal/run_formal.sh" "$copy/psn/dv/formal/$sby.sby" "$task" "$copy/run/$task")
  rc=$?
  # A host overflow needs a full buffer, deeper than the base case, so there the failed induction
  # step is the catch
  if [ $rc -eq 1 ]; then
    echo "planted $name: caught by $task (counterexample)"
    echo "$result" | sed -n '2,4s/^/  /p'
  elif [[ $task == *_prove ]] && grep -q "Temporal induction failed" "$copy/run/$task/logfile.txt" 2>/dev/null; then
    if proves_unchanged "$sby" "$task"; then
      echo "planted $name: caught by $task (induction fails)"
      echo "$result" | sed -n '2,4s/^/  /p'
    else
      echo "planted $name: NOT CAUGHT by $task (its induction fails without the bug as well)"
      missed=1
    fi
  else
    echo "planted $name: NOT CAUGHT by $task"
    echo "$result" | sed 's/^/  /'
    missed=1
  fi
done < "$(dirname "$0")/planted.txt"

exit $missed
