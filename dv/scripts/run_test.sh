#!/usr/bin/env bash
# Build one test from the tests.list files and run it on its seeds.
#
#   dv/scripts/run_test.sh NAME [SEED...]
#
# A tests.list line holds: name, top module, file list, defines (A=1,B or -),
# seeds (1,2,3), simulators (verilator, second or both), time-out in seconds
# per run (CPU seconds in Verilator), and a comment. The second simulator is
# the one tools/simulate.sh runs. ALL_SIMS=1 runs the lines marked second in
# Verilator too. An entry of the defines column that starts with + (+test=queue)
# is a run-time plusarg, not a define, so that tests differing only in those
# share one Verilator model. A run passes when it exits 0 and prints "PASS <top>",
# "PASS <name>" or "PASS <sequence>" of +test=<sequence>.
# BUILD is the build folder (default build). It holds the Verilator models that
# dv/scripts/build_model.sh shares between tests, and the compiler cache when
# ccache is installed. VERILATOR_JOBS and TOP_MODEL_JOBS set the compile jobs
# of a model.
# SRC_ROOT, if set, is the tree whose rtl/ and dv/ the test is built from (the
# mutation flow points it at a copy).
# Exit status: 0 pass, 1 failed by its own checks, 2 build error, 3 wall-clock
# time-out, 4 crash, 5 set-up error.
set -uo pipefail

repo=$(cd "$(dirname "$0")/../.." && pwd)
src_root=$(cd "${SRC_ROOT:-$repo}" && pwd)
build=${BUILD:-build}
[[ $build == /* ]] || build=$PWD/$build

name=${1:?usage: run_test.sh NAME [SEED...]}
shift
out=$build/$name
mkdir -p "$out"
rm -f "$out/result"

# The wall-clock seconds of the build and of the runs, and the CPU seconds of
# everything the test started, go to BUILD/NAME/seconds, so that the slow tests
# of a CI run can be found and its time on fewer cores estimated
started=$SECONDS
built=$SECONDS
run_pids=()
finish() {
  local code=$1 reason=$2 cpu
  ((${#run_pids[@]})) && kill "${run_pids[@]}" 2>/dev/null
  wait
  rm -f "$out"/verilator-seed*.dat

  # A run that reports every cycle wrote a log of 160 MB, so a log over 20 MB
  # keeps only its first 10 MB and its last MB
  for log in "$out"/*.log; do
    if [[ -f $log ]] && (($(stat -c %s "$log") > 20000000)); then
      {
        head -c 10000000 "$log"
        printf '\n[log cut to its first 10 MB and its last MB]\n'
        tail -c 1000000 "$log"
      } >"$log.cut" && mv "$log.cut" "$log"
    fi
  done

  times >"$out/times"
  cpu=$(awk 'NR == 2 {
    for (i = 1; i <= 2; i++) { split($i, t, /[ms]/); sum += 60 * t[1] + t[2] }
    printf "%d", sum + 0.5 }' "$out/times")
  rm -f "$out/times"
  echo "build $((built - started)) run $((SECONDS - built)) cpu $cpu" >"$out/seconds"
  if ((code == 0)); then
    echo "pass" >"$out/result"
    echo "ok    $name ($((SECONDS - started)) s)"
  else
    echo "fail $code $reason" >"$out/result"
    echo "FAIL  $name: $reason"
  fi
  exit "$code"
}

# Test line: name top file-list defines seeds simulators timeout comment
line=$(find "$repo/dv" -name tests.list -print0 | sort -z | xargs -0 cat |
  awk -v n="$name" '$1 == n && $1 !~ /^#/' | head -n 1)
[[ -n $line ]] || finish 5 "no such test in any tests.list"
read -r _ top flist defines seeds sims timeout_s _ <<<"$line"
[[ $timeout_s =~ ^[1-9][0-9]*$ ]] || finish 5 "bad tests.list line"
(($# > 0)) && seeds=$(IFS=,; echo "$*")
[[ -f $src_root/$flist ]] || finish 5 "missing file list $flist"

define_args=()
plus_args=()
sequence=$name
if [[ $defines != - ]]; then
  for define in ${defines//,/ }; do
    if [[ $define == +* ]]; then plus_args+=("$define"); else define_args+=("+define+$define"); fi
    [[ $define == +test=* ]] && sequence=${define#+test=}
  done
fi

case $sims in
  verilator) run_verilator=1 run_other=0 ;;
  both) run_verilator=1 run_other=1 ;;
  second) run_verilator=${ALL_SIMS:-0} run_other=1 ;;
  *) finish 5 "bad simulators column $sims" ;;
esac
[[ $run_verilator == [01] ]] || finish 5 "ALL_SIMS must be 0 or 1"

# One run of a seed in one simulator, in the background. A Verilator run gets
# the line's time-out in CPU seconds, and three times that in wall-clock
# seconds, because on a machine loaded by other jobs a run of 85 CPU-seconds
# took over 600 seconds. The second simulator compiles on every run, so it
# gets five more minutes.
start_run() {
  local sim=$1 seed=$2 log=$out/$1-seed$2.log
  if [[ $sim == verilator ]]; then
    (
      ulimit -c 0
      ulimit -S -t "$timeout_s"
      exec timeout $((3 * timeout_s)) "$model/sim" "+seed=$seed" +verilator+rand+reset+2 \
        "+verilator+seed+$seed" "${coverage_file[@]}" "${plus_args[@]}"
    ) >"$log" 2>&1 &
  else
    timeout $((timeout_s + 300)) "$repo/tools/simulate.sh" "$top" "$flist" "$seed" \
      "$out/other" "${define_args[@]}" "${plus_args[@]}" >"$log" 2>&1 &
  fi
  run_pids+=($!)
  run_names+=("$sim $seed")
}

# Every seed runs at once. The second simulator needs no model, so its runs
# start before the Verilator build.
cd "$src_root" || finish 5 "no source tree"
run_names=()
if ((run_other)); then
  for seed in ${seeds//,/ }; do
    start_run other "$seed"
  done
fi

# Verilator build, from random initial state with assertions on, shared by
# every test with the same top, file list, defines and sources. A run on the
# coverage model writes its counts beside its log, where they are deleted,
# because make coverage counts its own runs alone.
if ((run_verilator)); then
  command -v verilator >/dev/null || finish 5 "verilator not found on PATH"
  model=$(BUILD=$build "$repo/dv/scripts/build_model.sh" "$out/build.log" "$top" "$flist" \
    "${define_args[@]}") || finish 2 "build error, see $out/build.log"
  built=$SECONDS
  for seed in ${seeds//,/ }; do
    coverage_file=()
    [[ -f $model/coverage ]] && coverage_file=("+verilator+coverage+file+$out/verilator-seed$seed.dat")
    start_run verilator "$seed"
  done
fi

# Wait for every run, then judge them in order; pass needs exit 0 and the PASS line
statuses=()
for pid in "${run_pids[@]}"; do
  wait "$pid"
  statuses+=($?)
done
run_pids=()
for index in "${!run_names[@]}"; do
  read -r sim seed <<<"${run_names[index]}"
  status=${statuses[index]}
  log=$out/$sim-seed$seed.log
  if ((status == 124)); then
    finish 3 "wall-clock time-out, $sim seed $seed, see $log"
  elif ((status == 128 + 24)); then
    finish 3 "time-out after ${timeout_s} CPU seconds, $sim seed $seed, see $log"
  elif [[ $sim == other ]] && ((status == 2)); then
    finish 2 "build error in the second simulator, see $log"
  elif ((status == 125 || status == 126 || status == 127)); then
    finish 5 "could not start $sim, see $log"
  elif ((status > 128)); then
    finish 4 "crashed with status $status, $sim seed $seed, see $log"
  elif ((status != 0)) || ! grep -qx -e "PASS $top" -e "PASS $name" -e "PASS $sequence" "$log"; then
    finish 1 "$sim seed $seed, see $log"
  fi
done
finish 0 ""
