#!/usr/bin/env bash
# Run one testbench seed in Poppy, in four states with assertions on.
#
#   tools/simulate.sh TOP FILE_LIST SEED WORK_DIR [+define+...]
#
# Exit status: Poppy's own (0 pass, 1 error or failed assertion), or 2 when
# Poppy refused the source, so the runner can tell a build error from a failure.
set -uo pipefail

top=$1 flist=$2 seed=$3 work=$4
shift 4
command -v poppy >/dev/null || { echo "error: poppy not found on PATH" >&2; exit 127; }
mkdir -p "$work"

# One thread per run unless the caller asks for more. Left to itself Poppy
# starts a thread per core for every run, and with make -j running one test
# per core that took a fifth more CPU time than one thread each.
threads=(--threads 1 --build-threads 1)
[[ " $* " == *" --threads "* ]] && threads=()

poppy sim -f "$flist" "$@" "${threads[@]}" --top "$top" --seed "$seed" "+seed=$seed" \
  --status "$work/status-$seed.txt"
status=$?
if [[ $(head -n 1 "$work/status-$seed.txt" 2>/dev/null) == refused* ]]; then
  exit 2
fi
exit "$status"
