#!/usr/bin/env bash
# Line and branch coverage of the RTL from the passing top-level tests.
#
#   BUILD=build dv/scripts/coverage.sh
#
# Tests named in dv/known_issues.list are skipped. SRC_ROOT, if set, is the
# tree to build and run from. A build error or missing coverage file stops the
# script, and a failing run is left out of the figures and fails it at the end.
set -euo pipefail

repo=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-build}
[[ $build == /* ]] || build=$PWD/$build
out=$build/coverage
cd "${SRC_ROOT:-$repo}"
root=$PWD

command -v verilator >/dev/null || { echo "error: verilator not found on PATH"; exit 1; }
command -v verilator_coverage >/dev/null || { echo "error: verilator_coverage not found on PATH"; exit 1; }
# The model directory is kept so that an unchanged tree is not compiled again
rm -rf "$out/runs" "$out"/merged.* "$out"/*.txt
mkdir -p "$out/runs"

# Model with line coverage, which in Verilator 5 includes the branch points
echo "build rhm_tb with line coverage"
if ! verilator --binary --timing --assert --coverage-line --x-initial unique --x-assign unique \
  -Wno-fatal -CFLAGS -O2 -j "${VERILATOR_JOBS:-2}" --top-module rhm_tb -f dv/top/rhm_tb.f \
  +define+RHM_CFG_REDUCED -Mdir "$out/obj" -o sim >"$out/build.log" 2>&1; then
  tail -n 20 "$out/build.log"
  echo "error: coverage build failed, see $out/build.log"
  exit 1
fi

# Runs: name, plusargs, seeds and time-out from dv/top/tests.list
runs=()
while read -r name _ _ defines seeds _ timeout_s _; do
  reason=$(awk -v n="$name" '$1 == n {$1 = ""; sub(/^ /, ""); print; exit}' dv/known_issues.list)
  if [[ -n $reason ]]; then
    echo "skip $name: known issue, $reason"
    continue
  fi
  plus=$(tr ',' '\n' <<<"$defines" | { grep '^+' || true; } | paste -sd ' ')
  for seed in ${seeds//,/ }; do
    runs+=("$name $seed $((timeout_s * 3))${plus:+ $plus}")
  done
done < <(awk '$1 !~ /^#/ && NF' dv/top/tests.list)
((${#runs[@]} > 0)) || { echo "error: no top-level test to run"; exit 1; }

run_one() {
  local name=$1 seed=$2 limit=$3
  shift 3
  local log=$out/runs/$name-seed$seed.log
  if timeout "$limit" "$out/obj/sim" "+seed=$seed" +verilator+rand+reset+2 "+verilator+seed+$seed" \
    "+verilator+coverage+file+$out/runs/$name-seed$seed.dat" "$@" >"$log" 2>&1 &&
    grep -qx -e "PASS rhm_tb" -e "PASS $name" "$log"; then
    echo "ran  $name seed $seed"
  else
    echo "FAIL $name seed $seed, see $log"
    return 1
  fi
}
export -f run_one
export out
status=0
printf '%s\n' "${runs[@]}" | xargs -P "${COVERAGE_JOBS:-2}" -L 1 bash -c 'run_one "$@"' _ ||
  status=1

data=()
for run in "${runs[@]}"; do
  read -r name seed _ <<<"$run"
  grep -qx -e "PASS rhm_tb" -e "PASS $name" "$out/runs/$name-seed$seed.log" || continue
  [[ -s $out/runs/$name-seed$seed.dat ]] || { echo "error: no coverage data from $name seed $seed"; exit 1; }
  data+=("$out/runs/$name-seed$seed.dat")
done
((${#data[@]} > 0)) || { echo "error: no run passed"; exit 1; }

# Merge, then count the line and branch points of each RTL file
verilator_coverage --write "$out/merged.dat" "${data[@]}"
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat"
awk -v root="$root/" '
  /^SF:/ { file = substr($0, 4); sub("^" root, "", file); keep = file ~ /^rtl\// }
  keep && /^DA:/ { split(substr($0, 4), f, ","); lines[file]++; if (f[2] > 0) lines_hit[file]++ }
  keep && /^BRDA:/ { split(substr($0, 6), f, ","); branches[file]++; if (f[4] + 0 > 0) branches_hit[file]++ }
  END {
    for (file in lines) {
      printf "%6.1f%%  %5d/%-5d  %6.1f%%  %5d/%-5d  %s\n", 100 * lines_hit[file] / lines[file],
        lines_hit[file], lines[file], branches[file] ? 100 * branches_hit[file] / branches[file] : 100,
        branches_hit[file], branches[file], file
      all += lines[file]; covered += lines_hit[file]
      all_br += branches[file]; covered_br += branches_hit[file]
    }
    if (all == 0) exit 1
    printf "%6.1f%%  %5d/%-5d  %6.1f%%  %5d/%-5d  all RTL\n", 100 * covered / all, covered, all,
      all_br ? 100 * covered_br / all_br : 100, covered_br, all_br > "/dev/stderr"
  }' "$out/merged.info" 2>"$out/total.txt" | sort -n >"$out/per_file.txt" ||
  { echo "error: no RTL line in $out/merged.info"; exit 1; }
echo "coverage per RTL file from ${#data[@]} runs, least covered lines first:"
echo "  lines              branches"
cat "$out/per_file.txt" "$out/total.txt"
for file in $(grep -E '^rtl/.*\.sv$' rtl/rhm_base.f); do
  grep -q " $file\$" "$out/per_file.txt" || echo "no coverage points: $file"
done
((status == 0)) || echo "error: a coverage run failed, its data is left out"
exit "$status"
