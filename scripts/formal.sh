#!/usr/bin/env bash
# Runs every task of every formal/**/*.sby with SymbiYosys, FORMAL_JOBS (default
# nproc) at a time, one line each; fails unless each file has a prove task and every
# task (prove, or cover beside it) ends in PASS.
set -u
cd "$(dirname "$0")/.."
export FORMAL_TIMEOUT="${FORMAL_TIMEOUT:-600}" TMPDIR=/tmp
rm -rf build/formal && mkdir -p build/formal
status=0 jobs=()
while read -r file; do
  tasks=$(cd "$(dirname "$file")" && sby --dumptasks "$(basename "$file")" </dev/null) || { echo "ERROR     $file: unreadable"; status=1; continue; }
  proves=0
  for task in ${tasks:-""}; do
    mode=$(cd "$(dirname "$file")" && sby --dumpcfg "$(basename "$file")" $task </dev/null | sed -n 's/^mode[[:space:]]*//p')
    [ "$mode" = prove ] && proves=$((proves + 1))
    jobs+=("$file ${mode:-none}${task:+ $task}")
  done
  [ "$proves" -gt 0 ] || { echo "NO-PROOF  $file: no prove task"; status=1; }
done < <(find formal -name '*.sby' | sort)
[ "${#jobs[@]}" -gt 0 ] || { echo "formal: no .sby file under formal/"; exit 1; }

run() {
  local file=$1 mode=$2 task=${3:-} work result start
  work=$PWD/build/formal/$(echo "${file#formal/}" | sed 's/\.sby$//')${task:+_$task}
  mkdir -p "$(dirname "$work")"
  start=$(date +%s%N)
  if [ "$mode" != prove ] && [ "$mode" != cover ]; then
    result=NOT-PROVE
  else
    (cd "$(dirname "$file")" && timeout "$FORMAL_TIMEOUT" sby -f -d "$work" "$(basename "$file")" $task) >"$work.log" 2>&1
    case $? in
      124) result=TIMEOUT ;;
      *) result=$(sed -n 's/.*DONE (\([A-Z]*\), rc=[0-9]*).*/\1/p' "$work.log" | tail -1) ;;
    esac
  fi
  printf '%-9s %-52s %-5s %7.1f s\n' "${result:-ERROR}" "$file${task:+:$task}" "$mode" \
    "$(( ($(date +%s%N) - start) / 1000000 ))e-3"
}
export -f run

printf '%s\n' "${jobs[@]}" | xargs -P "${FORMAL_JOBS:-$(nproc)}" -L1 bash -c 'run "$@"' _ | tee build/formal/summary.txt
passed=$(grep -c '^PASS ' build/formal/summary.txt)
echo "formal: $passed of ${#jobs[@]} tasks PASS (logs in build/formal)"
[ "$status" -eq 0 ] && [ "$passed" -eq "${#jobs[@]}" ]
