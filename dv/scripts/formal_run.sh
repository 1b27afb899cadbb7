#!/usr/bin/env bash
# Run one SymbiYosys proof of dv/formal, or count the results of make formal.
#
#   dv/scripts/formal_run.sh NAME
#   dv/scripts/formal_run.sh --summary NAME...
#
# A proof passes only when sby ends with status PASS. FAIL, ERROR, UNKNOWN, a
# time-out (FORMAL_TIMEOUT wall-clock seconds, 900 unless set) or no status
# at all fails it, unless dv/known_issues.list names the proof. A cover run
# (mode cover) passes only if it also reached at least one cover statement and
# left none unreached. The result line goes to BUILD/formal/NAME/result, with
# the wall-clock seconds of the run.
set -uo pipefail

repo=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-build}
[[ $build == /* ]] || build=$PWD/$build

if [[ ${1:-} == --summary ]]; then
  shift
  passed=0 failed=0 known=0
  for name in "$@"; do
    result=$(cat "$build/formal/$name/result" 2>/dev/null || echo "fail no result")
    reason=$(awk -v n="$name" '$1 == n {$1 = ""; sub(/^ /, ""); print; exit}' \
      "$repo/dv/known_issues.list")
    echo "$name: $result"
    if [[ $result == pass* ]]; then
      passed=$((passed + 1))
      [[ -n $reason ]] && echo "note: $name is proved and can leave dv/known_issues.list"
    elif [[ -n $reason ]]; then
      known=$((known + 1))
      echo "known $name: $reason"
    else
      failed=$((failed + 1))
    fi
  done
  (($# == 0)) && echo "error: no proof ran"
  echo "$passed proved, $known known, $failed failed"
  (($# > 0 && failed == 0))
  exit
fi

name=${1:?usage: formal_run.sh NAME}
sby_file=$repo/dv/formal/$name.sby
out=$build/formal/$name
rm -rf "$out"
mkdir -p "$build/formal"

if ! command -v sby >/dev/null; then
  mkdir -p "$out"
  echo "fail sby not found on PATH" | tee "$out/result"
  exit 1
fi
if [[ ! -f $sby_file ]]; then
  mkdir -p "$out"
  echo "fail no $sby_file" | tee "$out/result"
  exit 1
fi

# sby resolves the [files] paths from the folder of the .sby file
started=$SECONDS
(cd "$repo/dv/formal" && TMPDIR=/tmp timeout "${FORMAL_TIMEOUT:-900}" \
  sby -f "$name.sby" -d "$out") >"$build/formal/$name.log" 2>&1
code=$?
seconds=$((SECONDS - started))
mv "$build/formal/$name.log" "$out/sby.log" 2>/dev/null

status=$(awk 'NR == 1 {print $1}' "$out/status" 2>/dev/null)
done_line=$(grep -o 'DONE ([A-Z]*, rc=[0-9]*)' "$out/sby.log" | tail -n 1)
mode=$(awk '/^\[/ {options = ($0 == "[options]")} options && $1 == "mode" {print $2; exit}' \
  "$sby_file")
reached=$(grep -c 'summary: *reached cover statement' "$out/sby.log")
unreached=$(awk '/summary: *unreached cover statements:/ {listed = 1; next}
  listed && /summary:   / {count++; next} {listed = 0} END {print count + 0}' "$out/sby.log")
if [[ $code -eq 124 ]]; then
  result="fail time-out after $seconds s"
elif [[ $mode == cover && $status == PASS && ($reached -eq 0 || $unreached -ne 0) ]]; then
  result="fail $reached covers reached, $unreached unreached (sby exit $code) after $seconds s"
elif [[ $status == PASS && $code -eq 0 && $done_line == "DONE (PASS, rc=0)" ]]; then
  result="pass $seconds s"
  [[ $mode == cover ]] && result="pass $seconds s, $reached covers reached"
else
  result="fail ${status:-no status} (sby exit $code) after $seconds s"
  [[ $mode == cover ]] && result+=", $reached covers reached, $unreached unreached"
fi
echo "$result" >"$out/result"
echo "formal $name: $result"
grep -E 'summary: +(failed|counterexample|engine_[0-9]+ .* returned|reached cover|unreached cover)' \
  "$out/sby.log" | sed 's/^.*summary: */  /'
[[ $result == pass* ]]
