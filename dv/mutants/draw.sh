#!/usr/bin/env bash
# Draws the mutant table once, 15 control lines and 15 others from the core and shell units
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
per_group=15

# A drawn table is only ever extended by hand, so a second draw is refused.
if [[ -e $table ]]; then
  echo "$table exists, not drawing again"
  exit 1
fi
shopt -s nullglob
sources=(rtl/core/*.v rtl/shell/*.v)
if (( ${#sources[@]} == 0 )); then
  echo "no RTL under rtl/core or rtl/shell"
  exit 1
fi

# operators, tried in turn from the row's own starting point
mutate='
  my @ops = (
    sub { $_[0] =~ s/(?<![=!])==(?!=)/!=/ },
    sub { $_[0] =~ s/!=(?!=)/==/ },
    sub { $_[0] =~ s/&&/||/ or $_[0] =~ s/ & / | / },
    sub { $_[0] =~ s/\|\|/&&/ or $_[0] =~ s/ \| / & / },
    sub { $_[0] =~ s/\bif \((.*)\)(\s*begin)?\s*$/"if (!($1))" . ($2 \/\/ "")/e },
    sub { $_[0] =~ s/\b1\x27b([01])\b/"1\x27b" . (1 - $1)/e
          or $_[0] =~ s/\b(\d+)\x27d(\d+)\b/"$1\x27d" . ($2 + 1 < 2 ** $1 ? $2 + 1 : $2 - 1)/e },
    sub { $_[0] =~ s/^(\s*assign\s+[\w\[\]:]+\s*=\s*)(?!0;)[^;]+;/${1}0;/
          or $_[0] =~ s/^(\s*\w+(\[[^\]]*\])?\s*<=\s*)(?!0;)[^;]+;/${1}0;/ },
    sub { $_[0] =~ /^\s*(if|assign|end else if)\b/ and
          ($_[0] =~ s/ < / <= / or ($_[0] !~ /^\s*\w+\s*<=/ and $_[0] =~ s/ <= / < /)) },
  );
  sub applicable {
    my ($text, $first) = @_;
    for my $step (0 .. $#ops) {
      my $new = $text;
      return ($new, ($first + $step) % @ops) if $ops[($first + $step) % @ops]->($new) && $new ne $text;
    }
    return;
  }
'

# candidates: file, line, group, text
candidates=$(perl -e "$mutate"'
  for my $file (@ARGV) {
    open my $in, "<", $file or die "$file: $!";
    while (my $text = <$in>) {
      chomp $text;
      next if $text =~ m{^\s*(//|`|\*|/\*)} || $text =~ /\$|\bassert\b|\b(input|output|wire|reg|parameter|localparam|module)\b/;
      next if $text =~ /\t/ || !applicable($text, 0);
      my $group = ($text =~ /\b(if|case|assign)\b/ && $text =~ /(valid|ready|state|_st\b|_en\b|enable)/i) ? "control" : "other";
      print "$file\t$.\t$group\t$text\n";
    }
  }' "${sources[@]}")

draw() {
  grep -P "\t$1\t" <<<"$candidates" | shuf -n "$per_group" --random-source=<(yes chuxiong-hn-mutants)
}

{
  echo "# Deliberate test bugs: one-line RTL faults, applied only to copies under build/mutants"
  printf 'id\tfile\tline\told\tnew\ttest\n'
  { draw control; draw other; } | perl -e "$mutate"'
    my $id = 0;
    while (<STDIN>) {
      chomp;
      my ($file, $line, $group, $text) = split /\t/, $_, 4;
      my ($new) = applicable($text, $id);
      $id++;
      printf "m%02d\t%s\t%d\t%s\t%s\t\n", $id, $file, $line, $text, $new;
    }'
} > "$table"

echo "$(( $(wc -l < "$table") - 2 )) mutants written to $table"
