#!/usr/bin/env bash
# Draw mutant lines from one unit's RTL and append them to the mutant table.
#
#   dv/scripts/mutant_draw.sh UNIT COUNT TEST
#
# UNIT names rtl/UNIT.sv and rtl/UNIT_*.sv (or rtl/prim/UNIT.sv). Half of the
# lines come from control logic (conditions in always blocks and assigns), the
# rest from any logic line, each drawn once with shuf. Each line gets one fault
# from the operator list below, picked with shuf among those that apply.
set -euo pipefail

unit=${1:?usage: mutant_draw.sh UNIT COUNT TEST}
count=${2:?usage: mutant_draw.sh UNIT COUNT TEST}
test=${3:?usage: mutant_draw.sh UNIT COUNT TEST}
repo=$(cd "$(dirname "$0")/../.." && pwd)
cd "$repo"
table=dv/mutants/mutants.tsv

files=()
for file in rtl/"$unit".sv rtl/"$unit"_*.sv rtl/prim/"$unit".sv; do
  [[ -f $file ]] && files+=("$file")
done
((${#files[@]} > 0)) || { echo "error: no RTL for unit $unit" >&2; exit 1; }
find dv -name tests.list -print0 | xargs -0 cat | awk -v t="$test" '$1 == t {f = 1} END {exit !f}' ||
  { echo "error: no test $test in any tests.list" >&2; exit 1; }

# Operators: each returns the mutated line, or nothing where it does not apply.
# Only the condition of an if, or the right-hand side of an assignment, changes.
ops=$(
  cat <<'PERL'
my $simple = qr/!?[A-Za-z_][\w.]*(?:\[[^\[\]]*\])*/;
sub split_line {
  my ($line) = @_;
  return ($1, $2) if $line =~ /^(\s*(?:end\s+)?(?:else\s+)?if\s*)(\(.*\).*)$/;
  return ($1, $2) if $line =~ /^(.*?\s(?:<=|=)\s)(.*)$/;
  return;
}
sub on_region {
  my ($line, $code) = @_;
  my ($head, $region) = split_line($line);
  return undef unless defined $region;
  my $new = $code->($region);
  return (defined $new && $new ne $region) ? $head . $new : undef;
}
my %ops = (
  invert_condition => sub {
    my ($l) = @_;
    return $1 . '(!' . $2 . ')' . $3
      if $l =~ /^(\s*(?:end\s+)?(?:else\s+)?if\s*)(\(.*\))(\s*begin)?\s*$/;
    return undef;
  },
  eq_to_ne => sub { on_region($_[0], sub { my $r = shift; $r =~ s/ == / != / ? $r : undef }) },
  ne_to_eq => sub { on_region($_[0], sub { my $r = shift; $r =~ s/ != / == / ? $r : undef }) },
  lt_to_le => sub { on_region($_[0], sub { my $r = shift; $r =~ s/ < / <= / ? $r : undef }) },
  # The <= of a statement behind an if is an assignment, so only the
  # condition's own parentheses are searched when the region starts with one
  le_to_lt => sub {
    on_region($_[0], sub {
      my $r = shift;
      if ($r =~ /^(\((?:[^()]++|(?1))*\))(.*)$/) {
        my ($condition, $rest) = ($1, $2);
        return $condition =~ s/ <= / < / ? $condition . $rest : undef;
      }
      $r =~ s/ <= / < / ? $r : undef;
    });
  },
  gt_to_ge => sub { on_region($_[0], sub { my $r = shift; $r =~ s/ > / >= / ? $r : undef }) },
  ge_to_gt => sub { on_region($_[0], sub { my $r = shift; $r =~ s/ >= / > / ? $r : undef }) },
  add_to_sub => sub { on_region($_[0], sub { my $r = shift; $r =~ s/ \+ / - / ? $r : undef }) },
  sub_to_add => sub { on_region($_[0], sub { my $r = shift; $r =~ s/ - / + / ? $r : undef }) },
  drop_and_term => sub {
    on_region($_[0], sub {
      my $r = shift;
      return $r if $r =~ s/(?<![\w\]\)'])$simple && //;
      return $r if $r =~ s/ && $simple(?![\w\[\(])//;
      undef;
    });
  },
  drop_or_term => sub {
    on_region($_[0], sub {
      my $r = shift;
      return $r if $r =~ s/(?<![\w\]\)'])$simple \|\| //;
      return $r if $r =~ s/ \|\| $simple(?![\w\[\(])//;
      undef;
    });
  },
  swap_constant => sub {
    on_region($_[0], sub {
      my $r = shift;
      return $r if $r =~ s/1'b0/1'b1/;
      return $r if $r =~ s/1'b1/1'b0/;
      return $r if $r =~ s/(?<![\w'])'0/'1/;
      return $r if $r =~ s/(?<![\w'])'1/'0/;
      undef;
    });
  },
  constant_off_by_one => sub {
    on_region($_[0], sub {
      my $r = shift;
      return $r if $r =~ s/(?<![\w'.\[:])(\d+)(?![\w'.])/$1 + 1/e;
      undef;
    });
  },
  stuck_assignment => sub {
    my ($l) = @_;
    return undef if $l =~ /^\s*(?:end\s+)?(?:else\s+)?if\b|^\s*for\b/;
    return "$1'1;" if $l =~ /^(.*?\s(?:<=|=)\s)(?:'0|\d*'[bdh]0+|0);\s*$/;
    return "$1'0;" if $l =~ /^(.*?\s(?:<=|=)\s)\S.*;\s*$/;
    undef;
  },
);
PERL
)

# Candidate lines: file, line, kind (control or logic)
candidates=$(perl -e "$ops"'
  for my $file (@ARGV) {
    open(my $fh, "<", $file) or die "$file: $!";
    my ($in_block, $indent, $in_assign, $n) = (0, 0, 0, 0);
    while (my $line = <$fh>) {
      $n++;
      chomp $line;
      (my $code = $line) =~ s{//.*$}{};
      next if $code =~ /^\s*$/ || $code =~ /`RHM_/;
      if (!$in_block && $code =~ /^(\s*)always(?:_ff|_comb|_latch)?\b/) {
        ($in_block, $indent) = (1, length $1);
        next;
      }
      if ($in_block && $code =~ /^(\s*)end\b/ && length($1) <= $indent) {
        $in_block = 0;
        next;
      }
      my $assign = $in_assign || $code =~ /^\s*assign\b/;
      $in_assign = $assign && $code !~ /;\s*$/;
      next unless $in_block || $assign;
      next unless grep { defined $ops{$_}->($code) } sort keys %ops;
      my $control = $code =~ /\bif\s*\(|\bcase\s*\(|\?|==|!=|&&|\|\||\s[<>]=?\s/ ? "control" : "logic";
      $control = "logic" if $code =~ /^\s*[\w.\[\]]+\s<=\s[^<>=!?&|]*;\s*$/;
      print "$file\t$n\t$control\n";
    }
  }' "${files[@]}")

half=$(((count + 1) / 2))
control=$(awk -F'\t' '$3 == "control"' <<<"$candidates" | shuf -n "$half")
rest=$(grep -vxF -f <(printf '%s\n' "$control") <<<"$candidates" | shuf -n $((count - $(grep -c . <<<"$control"))))
drawn=$(printf '%s\n%s\n' "$control" "$rest" | grep . || true)
(($(grep -c . <<<"$drawn") == count)) || echo "warning: only $(grep -c . <<<"$drawn") lines found" >&2

# Table with its header on first use
if [[ ! -f $table ]]; then
  mkdir -p "$(dirname "$table")"
  {
    echo "# Deliberate test bugs, each planted by make mutants on a copy of rtl/ and never in the product."
    echo "# Rows are drawn by dv/scripts/mutant_draw.sh and only added. A row leaves only when its line is gone or it does not build."
    printf 'id\tunit\tfile\tline\told\tnew\ttest\n'
  } >"$table"
fi
last=$(awk -F'\t' '$1 ~ /^m[0-9]+$/ {n = substr($1, 2) + 0; if (n > max) max = n} END {print max + 0}' "$table")

while IFS=$'\t' read -r file line _; do
  [[ -n $file ]] || continue
  old=$(sed -n "${line}p" "$file")
  op=$(perl -e "$ops"'print join("\n", grep { defined $ops{$_}->($ARGV[0]) } sort keys %ops)' "$old" | shuf -n 1)
  new=$(perl -e "$ops"'print $ops{$ARGV[1]}->($ARGV[0])' "$old" "$op")
  last=$((last + 1))
  trim() { sed -e 's/^[[:space:]]*//' -e 's/[[:space:]]*$//' <<<"$1"; }
  printf 'm%03d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$last" "$unit" "$file" "$line" "$(trim "$old")" \
    "$(trim "$new")" "$test" >>"$table"
  echo "m$(printf %03d "$last") $file:$line $op"
done <<<"$drawn"
