#!/usr/bin/env bash
# Apply each row of dv/mutants/mutants.tsv to a copy of rtl/ and run its test.
#
# A row is killed only when its test fails by its own checks or watchdog. A
# build error, a crash or a wall-clock time-out is never a kill. A row that its
# test does not kill is proved equivalent when dv/mutants/ID.eqy, run by eqy on
# the unchanged tree (gold/) against the planted copy (gate/), passes. Rows
# whose line is gone or that do not build are reported and left out of the
# count, and every other row that is neither killed nor proved must be waived
# in dv/mutants/waivers.tsv.
set -uo pipefail

repo=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD:-build}
[[ $build == /* ]] || build=$PWD/$build
table=$repo/dv/mutants/mutants.tsv
waivers=$repo/dv/mutants/waivers.tsv
work=$build/mutants

# One row of make ci's job pool, by its id: run only on a test that passed
if [[ ${1:-} == --row ]]; then
  row=$(awk -F'\t' -v id="$2" '$1 == id' "$table")
  test=$(cut -f 7 <<<"$row")
  if [[ $(cat "$build/$test/result" 2>/dev/null) != pass ]]; then
    rm -rf "${work:?}/$2"
    mkdir -p "$work/$2"
    echo "no-baseline" >"$work/$2/outcome"
    exit 0
  fi
  export CCACHE_DIR=$build/ccache
  set -- --one "$row"
fi

# One row: copy, plant, run. Writes the outcome to its folder.
if [[ ${1:-} == --one ]]; then
  IFS=$'\t' read -r id _ file line old new test <<<"$2"
  dir=$work/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r "$repo/rtl" "$dir/rtl"
  ln -s "$repo/dv" "$dir/dv"
  ln -s "$repo/syn" "$dir/syn"
  outcome() { echo "$1" >"$dir/outcome"; }

  # Follow the recorded line through the edits made since the row was last
  # committed, because a line that only moved can share its text with others.
  # An edited line maps to 0, so only its text can place it. A row not yet
  # committed, or a tree without history, keeps its number.
  row_at=$(awk -F'\t' -v id="$id" '$1 == id {print NR}' "$table")
  since=$(git -C "$repo" blame --porcelain -L "$row_at,$row_at" -- dv/mutants/mutants.tsv 2>/dev/null |
    awk 'NR == 1 {print $1}')
  if [[ -n $since && $since != 0000000000000000000000000000000000000000 ]]; then
    line=$(git -C "$repo" diff -U0 "$since" -- "$file" | perl -ne '
        BEGIN { ($line, $shift, $hit) = (@ARGV, 0, 0); @ARGV = () }
        next unless /^@@ -(\d+)(?:,(\d+))? \+\d+(?:,(\d+))? @@/;
        my ($start, $old, $new) = ($1, $2 // 1, $3 // 1);
        $hit = 1 if $old && $line >= $start && $line < $start + $old;
        $shift += $new - $old if ($old ? $start : $start + 1) <= $line;
        END { print $hit ? 0 : $line + $shift }
      ' "$line")
  fi

  # Plant at that line, or at the one line that still holds the text
  if ! perl -e '
      my ($path, $line, $old, $new) = @ARGV;
      open(my $fh, "<", $path) or exit 2;
      my @lines = <$fh>;
      close $fh;
      my $trim = sub { my $t = shift; $t =~ s/^\s+|\s+$//g; $t };
      my $at = $line - 1;
      if ($at < 0 || $at > $#lines || $trim->($lines[$at]) ne $old) {
        my @hits = grep { $trim->($lines[$_]) eq $old } 0 .. $#lines;
        exit 2 unless @hits == 1;
        $at = $hits[0];
      }
      my ($indent) = $lines[$at] =~ /^(\s*)/;
      $lines[$at] = "$indent$new\n";
      open($fh, ">", $path) or exit 2;
      print $fh @lines;
    ' "$dir/$file" "$line" "$old" "$new"; then
    outcome gone
    exit 0
  fi

  SRC_ROOT=$dir BUILD=$dir/build "$repo/dv/scripts/run_test.sh" "$test" >"$dir/run.log" 2>&1
  case $? in
    0) outcome survived ;;
    1) outcome killed ;;
    2) outcome "no-build" ;;
    3) outcome time-out ;;
    4) outcome crashed ;;
    *) outcome error ;;
  esac

  # Equivalence proof of a survivor. Anything short of eqy's PASS leaves the
  # row not killed.
  if [[ $(cat "$dir/outcome") == survived && -f $repo/dv/mutants/$id.eqy ]]; then
    mkdir -p "$dir/proof"
    ln -s "$repo" "$dir/proof/gold"
    ln -s "$dir" "$dir/proof/gate"
    if ! command -v eqy >/dev/null; then
      echo "error: eqy not found on PATH" >"$dir/proof.log"
    else
      (cd "$dir/proof" && timeout "${PROOF_TIMEOUT:-1800}" eqy -f "$repo/dv/mutants/$id.eqy" \
        -d run) >"$dir/proof.log" 2>&1
      status=$?
      if ((status == 0)) && [[ -f $dir/proof/run/PASS ]]; then
        outcome proved
        rm -rf "$dir/proof/run"
      else
        echo "eqy exit status $status" >>"$dir/proof.log"
      fi
    fi
  fi

  # Keep the logs, and the planted copy only where the row was not killed
  rm -rf "$dir/build/models"
  [[ $(cat "$dir/outcome") =~ ^(killed|proved)$ ]] && rm -rf "$dir/rtl"
  exit 0
fi

rows=$(awk -F'\t' '$1 ~ /^m[0-9]+$/' "$table" 2>/dev/null)
if [[ -z $rows ]]; then
  echo "0 mutants"
  exit 0
fi

# At most two waivers, each with a reason
if [[ -f $waivers ]]; then
  if awk -F'\t' '$1 ~ /^m[0-9]+$/ && (NF < 2 || $2 == "")' "$waivers" | grep -q .; then
    echo "error: every waiver in dv/mutants/waivers.tsv needs a reason"
    exit 1
  fi
  if (($(awk -F'\t' '$1 ~ /^m[0-9]+$/' "$waivers" | wc -l) > 2)); then
    echo "error: more than two waived mutants"
    exit 1
  fi
fi

# Every test must pass on the unchanged tree first, or no kill means anything.
# A pass that make test left in the same build folder is taken as it is, and
# the mutant builds share that folder's compiler cache, so only the planted
# module is compiled again. With --summary, the rows have run in make ci's job
# pool and only their outcomes are counted.
summary=0
[[ ${1:-} == --summary ]] && summary=1
export CCACHE_DIR=$build/ccache
if ((!summary)); then
  for test in $(cut -f 7 <<<"$rows" | sort -u); do
    [[ $(cat "$build/$test/result" 2>/dev/null) == pass ]] || echo "$test"
  done | BUILD=$build xargs -r -P "${JOBS:-4}" -I '{}' "$repo/dv/scripts/run_test.sh" '{}' >/dev/null
fi
status=0
for test in $(cut -f 7 <<<"$rows" | sort -u); do
  if [[ $(cat "$build/$test/result" 2>/dev/null) != pass ]]; then
    echo "error: $test fails without a mutant, see $build/$test"
    status=1
  fi
done
((status == 0)) || exit 1

if ((!summary)); then
  printf '%s\n' "$rows" | tr '\n' '\0' |
    xargs -0 -P "${JOBS:-4}" -I '{}' "$0" --one '{}'
fi

killed=0 proved=0 survived=0 excluded=0
while IFS=$'\t' read -r id unit file line _; do
  outcome=$(cat "$work/$id/outcome" 2>/dev/null || echo error)
  case $outcome in
    killed) killed=$((killed + 1)) ;;
    proved)
      proved=$((proved + 1))
      echo "proved $id ($file:$line): equivalent, see $work/$id/proof.log"
      ;;
    gone | no-build)
      excluded=$((excluded + 1))
      echo "excluded $id ($file:$line): $outcome, the row leaves the table"
      ;;
    *)
      reason=$(awk -F'\t' -v id="$id" '$1 == id {print $2}' "$waivers" 2>/dev/null)
      if [[ -n $reason ]]; then
        echo "waived $id ($file:$line, $outcome): $reason"
      else
        survived=$((survived + 1))
        echo "SURVIVED $id ($file:$line): $outcome, see $work/$id/run.log"
      fi
      ;;
  esac
done <<<"$rows"

echo "mutants: $(wc -l <<<"$rows") rows, $killed killed, $proved proved equivalent," \
  "$survived not killed, $excluded excluded"
((survived == 0))
