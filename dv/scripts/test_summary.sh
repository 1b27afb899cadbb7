#!/usr/bin/env bash
# Count the results of make test and print its closing line.
#
#   dv/scripts/test_summary.sh BUILD NAME...
set -uo pipefail

build=$1
shift
repo=$(cd "$(dirname "$0")/../.." && pwd)
passed=0 failed=0 known=0

for name in "$@"; do
  result=$(cat "$build/$name/result" 2>/dev/null || echo "fail no result")
  reason=$(awk -v n="$name" '$1 == n {$1 = ""; sub(/^ /, ""); print; exit}' \
    "$repo/dv/known_issues.list")
  if [[ $result == pass ]]; then
    passed=$((passed + 1))
    [[ -n $reason ]] && echo "note: $name passes and can leave dv/known_issues.list"
  elif [[ -n $reason ]]; then
    known=$((known + 1))
    echo "known $name: $reason"
  else
    failed=$((failed + 1))
  fi
done

(($# == 0)) && echo "error: no test ran"
echo "$known known"
echo "$passed passed, $failed failed"
(($# > 0 && failed == 0))
