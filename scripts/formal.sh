#!/usr/bin/env bash
# Runs every formal/**/*.sby with SymbiYosys, FORMAL_JOBS at a time, one line
# per proof; fails unless each is a prove-mode job that ends in PASS.
set -u
cd "$(dirname "$0")/.."
export FORMAL_TIMEOUT="${FORMAL_TIMEOUT:-600}" TMPDIR=/tmp
mapfile -t proofs < <(find formal -name '*.sby' | sort)
[ "${#proofs[@]}" -gt 0 ] || { echo "formal: no .sby file under formal/"; exit 1; }
rm -rf build/formal && mkdir -p build/formal

prove() {
  local job=${1#formal/} work status start
  work=$PWD/build/formal/${job%.sby}
  mkdir -p "$(dirname "$work")"
  start=$(date +%s%N)
  if ! grep -Eq '^mode[[:space:]]+prove' "$1"; then
    status=NOT-PROVE
  else
    (cd "$(dirname "$1")" && timeout "$FORMAL_TIMEOUT" sby -f -d "$work" "$(basename "$1")") >"$work.log" 2>&1
    case $? in
      124) status=TIMEOUT ;;
      *) status=$(sed -n 's/.*DONE (\([A-Z]*\), rc=[0-9]*).*/\1/p' "$work.log" | tail -1) ;;
    esac
  fi
  printf '%-9s %-44s %7.1f s\n' "${status:-ERROR}" "$1" "$(( ($(date +%s%N) - start) / 1000000 ))e-3"
}
export -f prove

printf '%s\n' "${proofs[@]}" | xargs -P "${FORMAL_JOBS:-4}" -I{} bash -c 'prove {}' | tee build/formal/summary.txt
passed=$(grep -c '^PASS ' build/formal/summary.txt)
echo "formal: $passed of ${#proofs[@]} proofs PASS (logs in build/formal)"
[ "$passed" -eq "${#proofs[@]}" ]
