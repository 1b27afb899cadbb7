#!/usr/bin/env bash
# Line, branch and cover-point coverage of the default build.
#
#   BUILD=build dv/scripts/coverage.sh [TEST...]
#
# Runs the tests of dv/coverage/runs.list (or the tests named) on the Verilator
# model of rhm_tb on dv/top/rhm_tb_full.f, which dv/scripts/build_model.sh
# builds with line, branch and user coverage, each with the plusargs, seeds
# and time-out of its tests.list line, COVERAGE_JOBS at a time. The
# exclusions of dv/coverage/exclusions.txt are taken out of the counts. Fails
# if a run fails, if lines or branches of the RTL are under 90%, or if a cover
# point of the testbench was never hit.
# SRC_ROOT, if set, is the tree to build and run from.
set -uo pipefail

repo=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-build}
[[ $build == /* ]] || build=$PWD/$build
out=$build/coverage
cd "${SRC_ROOT:-$repo}" || exit 1
root=$PWD
min_percent=90
flist=dv/top/rhm_tb_full.f
defines=(+define+RHM_CFG_REDUCED)

die() {
  echo "error: $*"
  exit 1
}

command -v verilator >/dev/null || die "verilator not found on PATH"
command -v verilator_coverage >/dev/null || die "verilator_coverage not found on PATH"
[[ -f dv/coverage/runs.list ]] || die "dv/coverage/runs.list is missing"
[[ -f dv/coverage/exclusions.txt ]] || die "dv/coverage/exclusions.txt is missing"
rm -rf "$out/runs" "$out"/merged.* "$out"/*.txt
mkdir -p "$out/runs"

# Model, shared with the Verilator runs of the tests on the same build
started=$SECONDS
echo "model of rhm_tb on $flist with coverage"
model=$(BUILD=$build TOP_MODEL_JOBS=${VERILATOR_JOBS:-2} "$repo/dv/scripts/build_model.sh" "$out/build.log" \
  rhm_tb "$flist" "${defines[@]}") || {
  tail -n 20 "$out/build.log"
  die "coverage build failed, see $out/build.log"
}
[[ -f $model/coverage ]] || die "the model of $flist does not count coverage"
echo "model ready in $((SECONDS - started)) s"

# Runs: each test's plusargs, seeds and time-out from its tests.list line
if (($# > 0)); then
  names=("$@")
else
  mapfile -t names < <(awk '$1 !~ /^#/ && NF {print $1}' dv/coverage/runs.list)
fi
((${#names[@]} > 0)) || die "no test to run"
runs=()
for name in "${names[@]}"; do
  line=$(find dv -name tests.list -not -path 'dv/coverage/*' -print0 | sort -z | xargs -0 cat |
    awk -v n="$name" '$1 == n' | head -n 1)
  [[ -n $line ]] || die "$name is in no tests.list"
  read -r _ top _ test_defines seeds _ timeout_s _ <<<"$line"
  [[ $top == rhm_tb ]] || die "$name is not a top-level test"
  [[ $timeout_s =~ ^[1-9][0-9]*$ ]] || die "bad tests.list line of $name"
  plus=$(tr ',' '\n' <<<"$test_defines" | { grep '^+' || true; } | paste -sd ' ')
  for seed in ${seeds//,/ }; do
    runs+=("$name $seed $timeout_s${plus:+ $plus}")
  done
done

# Each run gets its line's time-out in CPU seconds, doubled for the counting,
# and three times that in wall-clock seconds
run_one() {
  local name=$1 seed=$2 limit=$(($3 * 2)) status cpu
  shift 3
  local log=$out/runs/$name-seed$seed.log started=$SECONDS
  (
    ulimit -c 0
    ulimit -S -t "$limit"
    exec timeout $((3 * limit)) "$model/sim" "+seed=$seed" +verilator+rand+reset+2 \
      "+verilator+seed+$seed" "+verilator+coverage+file+$out/runs/$name-seed$seed.dat" "$@"
  ) >"$log" 2>&1
  status=$?
  times >"$out/runs/$name-seed$seed.times"
  cpu=$(awk 'NR == 2 {
    for (i = 1; i <= 2; i++) { split($i, t, /[ms]/); sum += 60 * t[1] + t[2] }
    printf "%d", sum + 0.5 }' "$out/runs/$name-seed$seed.times")
  rm -f "$out/runs/$name-seed$seed.times"
  echo "$name $seed $cpu" >"$out/runs/$name-seed$seed.cpu"
  if ((status == 0)) && grep -q -x -e "PASS rhm_tb" -e "PASS $name" \
    -e "PASS $(sed -n 's/.*+test=\([^ ]*\).*/\1/p' <<<"$*")" "$log"; then
    echo "ran   $name seed $seed ($((SECONDS - started)) s, $cpu CPU seconds)"
    touch "$out/runs/$name-seed$seed.pass"
  else
    echo "FAIL  $name seed $seed, status $status, see $log"
  fi
}
export -f run_one
export out model
started=$SECONDS
printf '%s\n' "${runs[@]}" | xargs -P "${COVERAGE_JOBS:-2}" -L 1 bash -c 'run_one "$@"' _
echo "${#runs[@]} runs in $((SECONDS - started)) s, $(cat "$out"/runs/*.cpu | awk '{sum += $3} END {print sum}') CPU seconds"

status=0
data=()
for run in "${runs[@]}"; do
  read -r name seed _ <<<"$run"
  if [[ ! -f $out/runs/$name-seed$seed.pass ]]; then
    status=1
    continue
  fi
  [[ -s $out/runs/$name-seed$seed.dat ]] || die "no coverage data from $name seed $seed"
  data+=("$out/runs/$name-seed$seed.dat")
done
((${#data[@]} > 0)) || die "no run passed"

# Merge
verilator_coverage --write "$out/merged.dat" "${data[@]}" || die "merge failed"
verilator_coverage --write-info "$out/merged.info" "$out/merged.dat" || die "no info file"

# Lines and branches per RTL file, less the exclusions
awk -v root="$root/" -v excl=dv/coverage/exclusions.txt -v used="$out/exclusions_used.txt" '
  BEGIN {
    while ((getline row < excl) > 0) {
      if (row ~ /^#/ || row !~ /[^ \t]/) continue
      split(row, f, /\t+/)
      if (f[3] == "") { print "error: exclusion without a reason: " row > "/dev/stderr"; bad = 1; continue }
      n++; ex_file[n] = f[1]; ex_what[n] = f[2]
    }
    close(excl)
    if (bad) exit 2
  }
  function excluded(file, line,    i, range) {
    for (i = 1; i <= n; i++) {
      if (ex_file[i] != file && !(ex_file[i] ~ /\*$/ && index(file, substr(ex_file[i], 1, length(ex_file[i]) - 1)) == 1)) continue
      if (ex_what[i] ~ /^\//) {
        if (!(file in text)) load(file)
        if (text[file, line] ~ substr(ex_what[i], 2, length(ex_what[i]) - 2)) { hits[i]++; return 1 }
      } else {
        split(ex_what[i], range, "-")
        if (range[2] == "") range[2] = range[1]
        if (line >= range[1] + 0 && line <= range[2] + 0) { hits[i]++; return 1 }
      }
    }
    return 0
  }
  function load(file,    count, row) {
    text[file] = 1
    while ((getline row < (root file)) > 0) text[file, ++count] = row
    close(root file)
  }
  /^SF:/ { file = substr($0, 4); sub("^" root, "", file); keep = file ~ /^rtl\// }
  keep && /^DA:/ {
    split(substr($0, 4), f, ",")
    if (excluded(file, f[1])) { lines_out[file]++; next }
    lines[file]++; if (f[2] > 0) lines_hit[file]++
  }
  keep && /^BRDA:/ {
    split(substr($0, 6), f, ",")
    if (excluded(file, f[1])) { branches_out[file]++; next }
    branches[file]++; if (f[4] + 0 > 0) branches_hit[file]++
  }
  END {
    if (bad) exit 2
    for (file in lines) {
      printf "%6.1f%%  %5d/%-5d  %6.1f%%  %5d/%-5d  %4d  %s\n", 100 * lines_hit[file] / lines[file],
        lines_hit[file], lines[file], branches[file] ? 100 * branches_hit[file] / branches[file] : 100,
        branches_hit[file], branches[file], lines_out[file] + branches_out[file], file
      all += lines[file]; covered += lines_hit[file]
      all_br += branches[file]; covered_br += branches_hit[file]
    }
    if (all == 0) exit 1
    for (i = 1; i <= n; i++) if (!hits[i]) print ex_file[i] "\t" ex_what[i] > used
    printf "%6.1f%%  %5d/%-5d  %6.1f%%  %5d/%-5d        all RTL\n", 100 * covered / all, covered, all,
      all_br ? 100 * covered_br / all_br : 100, covered_br, all_br > "/dev/stderr"
    printf "%d %d %d %d\n", covered, all, covered_br, all_br > (used ".total")
  }' "$out/merged.info" 2>"$out/total.txt" | sort -n >"$out/per_file.txt" || {
  cat "$out/total.txt"
  die "no RTL line in $out/merged.info, or a bad exclusion"
}
echo "coverage per RTL file from ${#data[@]} runs, least covered lines first:"
echo "  lines              branches           excluded"
cat "$out/per_file.txt" "$out/total.txt"
for file in $(grep -E '^rtl/.*\.sv$' rtl/rhm_sources.f); do
  grep -q " $file\$" "$out/per_file.txt" || echo "no coverage points: $file"
done
if [[ -s $out/exclusions_used.txt ]]; then
  echo "error: exclusions that match no coverage point:"
  cat "$out/exclusions_used.txt"
  status=1
fi
read -r covered all covered_br all_br <"$out/exclusions_used.txt.total"
if ((100 * covered < min_percent * all)); then
  echo "error: line coverage under $min_percent%"
  status=1
fi
if ((100 * covered_br < min_percent * all_br)); then
  echo "error: branch coverage under $min_percent%"
  status=1
fi

# Cover points of the testbench: covergroup bins and cover statements of dv/
tr '\001\002' '|=' <"$out/merged.dat" | awk -v root="$root/" '
  /^C / && /\|t=(covergroup|user)\|/ && /\|f=[^|]*dv\/top\// {
    count = $NF; name = $0
    sub(/.*\|h=/, "", name); sub(/'"'"' [0-9]+$/, "", name)
    points[name] += count
  }
  END { for (name in points) print (points[name] > 0 ? "hit " : "MISS"), points[name], name }' |
  sort -k 3 >"$out/cover_points.txt"
[[ -s $out/cover_points.txt ]] || die "no cover point of the testbench in the coverage data"
echo "cover points: $(grep -c '^hit' "$out/cover_points.txt") of $(wc -l <"$out/cover_points.txt") hit"
# A missed point that dv/known_issues.list names is reported with its reason
# and does not fail the target, as a known failing test does not
awk 'NR == FNR { if ($1 !~ /^#/ && NF) known[$1] = 1; next }
  $1 == "MISS" { print (($3 in known) ? "known " : "missed ") $3 }' \
  dv/known_issues.list "$out/cover_points.txt" >"$out/cover_missed.txt"
if grep -q '^known' "$out/cover_missed.txt"; then
  echo "cover points never hit, listed in dv/known_issues.list:"
  awk '$1 == "known" {print "  " $2}' "$out/cover_missed.txt"
fi
if grep -q '^missed' "$out/cover_missed.txt"; then
  echo "error: cover points never hit:"
  awk '$1 == "missed" {print "  " $2}' "$out/cover_missed.txt"
  status=1
fi
((status == 0)) || echo "error: make coverage failed"
exit "$status"
