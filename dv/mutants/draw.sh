#!/usr/bin/env bash
# Draws the rows of the mutant table: the first 30, and later draws that only append
set -euo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
per_group=15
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
  # From the seventh draw on, a port connection may be left open.
  push @ops, sub { $_[0] =~ s/^(\s*\.\w+\s*)\((?!\s*\)).*\)(,?)\s*$/$1()$2/ } if $ENV{RULE} eq "seventh";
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
# The seventh rule also takes the port connections of an instance, but not its parameter
# assignments, and counts one as control by its port name or the signal connected to it, with
# chip and write enables (ce, we) added to the names of control signals.
# Until the fourth draw, a line whose first operator was the equality flip was dropped, because
# applicable() in scalar context gives the operator index, which is then zero. The fourth draw
# takes the result in list context, and the earlier draws keep the rule they were drawn with.
# The first rule found no control line in chx_scrub.v or chx_fault_inject.v, so the second draw
# counts a line as control when it is a condition or writes a handshake, state or enable signal.
candidates() {
  perl -e "$mutate"'
    for my $file (@ARGV) {
      open my $in, "<", $file or die "$file: $!";
      my $in_params = 0;
      while (my $text = <$in>) {
        chomp $text;
        $in_params = 1 if $text =~ /#\s*\(\s*$/;
        $in_params = 0 if $text =~ /^\s*\)\s*\w+\s*\(/;
        # From the eighth draw on, the closing ") (" of a module header also ends the parameters.
        $in_params = 0 if $ENV{EIGHTH} && $text =~ /^\s*\)\s*\(\s*$/;
        next if $text =~ m{^\s*(//|`|\*|/\*)} || $text =~ /\$|\bassert\b|\b(input|output|wire|reg|parameter|localparam|module)\b/;
        next if $ENV{RULE} eq "seventh" && $in_params;
        next if $text =~ /\t/ || !($ENV{RULE} =~ /^(fourth|seventh)$/ ? (() = applicable($text, 0)) : applicable($text, 0));
        my $group;
        if ($ENV{RULE} eq "seventh") {
          my ($target) = $text =~ /^\s*(?:assign\s+|\.)?(\w+)/;
          my ($connected) = $text =~ /^\s*\.\w+\s*\((.*)\)/;
          $group = ($text =~ /^\s*(end else )?if\b|\bcase\b/ ||
                    ("$target " . ($connected // "")) =~
                      /valid|ready|req|take|fire|grant|hold|busy|arm|state|_st\b|_en\b|enable|fence|\b(ce|we)\b/i)
                   ? "control" : "other";
        } elsif ($ENV{RULE} eq "first") {
          $group = ($text =~ /\b(if|case|assign)\b/ && $text =~ /(valid|ready|state|_st\b|_en\b|enable)/i) ? "control" : "other";
        } else {
          my ($target) = $text =~ /^\s*(?:assign\s+)?(\w+)/;
          $group = ($text =~ /^\s*(end else )?if\b|\bcase\b/ ||
                    $target =~ /valid|ready|req|take|fire|grant|hold|busy|arm|state|_st\b|_en\b|enable|fence/i)
                   ? "control" : "other";
        }
        print "$file\t$.\t$group\t$text\n";
      }
    }' "$@"
}

# pick lines of one group with a fixed random source
pick() {
  grep -P "\t$1\t" | shuf -n "$2" --random-source=<(yes "$3") || true
}

# rows from picked lines, numbered from the given id
rows_from() {
  FIRST=$1 perl -e "$mutate"'
    my $id = $ENV{FIRST} - 1;
    while (<STDIN>) {
      chomp;
      my ($file, $line, $group, $text) = split /\t/, $_, 4;
      my ($new) = applicable($text, $id);
      $id++;
      printf "m%02d\t%s\t%d\t%s\t%s\t%s\n", $id, $file, $line, $text, $new, $ENV{"TEST_$id"} // "";
    }'
}

# First draw: 15 control and 15 other lines over the core and shell units, tests filled in later.
if [[ ! -e $table ]]; then
  lines=$(RULE=first candidates "${sources[@]}")
  {
    echo "# Deliberate test bugs: one-line RTL faults, applied only to copies under build/mutants"
    printf 'id\tfile\tline\told\tnew\ttest\n'
    { pick control "$per_group" chuxiong-hn-mutants <<<"$lines"
      pick other "$per_group" chuxiong-hn-mutants <<<"$lines"; } |
      rows_from 1
  } > "$table"
  echo "$(( $(wc -l < "$table") - 2 )) mutants written to $table"
  exit 0
fi

# Second draw, after seven lines of the first had gone and seven units had been added. Each new
# unit gets one control and one other line, and 4 control and 4 other lines come from every core
# and shell file. chx_slice_core.v is left out because only the top-level testbench builds it.
new_units=(rtl/shell/chx_fault_mgr.v rtl/shell/chx_fault_mgr_ledger.v rtl/shell/chx_fault_inject.v
           rtl/shell/chx_regs.v rtl/core/chx_excl_mon.v rtl/core/chx_sf_quar.v rtl/core/chx_scrub.v)
second_sources=()
for file in "${sources[@]}"; do
  [[ $file == rtl/core/chx_slice_core.v ]] || second_sources+=("$file")
done
seed=chuxiong-hn-mutants-2

# A line that already has a row is not drawn again.
taken=$(awk -F'\t' '/^m[0-9]/ { print $2 "\t" $4 }' "$table")
fresh() {
  awk -F'\t' 'NR == FNR { seen[$0] = 1; next } !(($1 "\t" $4) in seen)' <(echo "$taken") -
}

# The unit testbench that builds each file
test_of() {
  case $1 in
    rtl/shell/chx_fault_mgr.v | rtl/shell/chx_fault_mgr_ledger.v) echo test-fault-mgr ;;
    rtl/shell/chx_regs.v) echo test-regs ;;
    rtl/shell/chx_data_*.v | rtl/shell/chx_ecc72_*.v) echo test-dbuf ;;
    rtl/shell/* | rtl/ram/*) echo test-lockstep ;;
    rtl/core/chx_slice_core.v) echo test-core-start ;;
    rtl/core/chx_tracker*.v | rtl/core/chx_excl_mon.v) echo "test-tracker TRACKER_SEEDS=1 TRACKER_CFGS=small" ;;
    rtl/core/chx_snoop*.v | rtl/core/chx_axi*.v | rtl/core/chx_line_map.v) echo test-snpaxi ;;
    rtl/core/*) echo test-sf-pipe ;;
  esac
}

# Ninth draw, after the copy-back grant hold: a control and then an other line among the lines that
# the hold's commit added to chx_ingress_grant.v, under the seventh rule. The draw needs the file as
# that commit left it, so that the added lines keep their numbers.
ninth_file=rtl/core/chx_ingress_grant.v
ninth_commit=20ba0f917cc69acb2a898de5cd5e20f085aefb2d
if grep -q '^m104\b' "$table"; then
  if grep -q '^m126\b' "$table"; then
    echo "$table already holds the ninth draw"
    exit 1
  fi
  git diff --quiet "$ninth_commit" -- "$ninth_file" ||
    { echo "$ninth_file differs from the copy-back hold's commit"; exit 1; }
  added=$(git diff -U0 "$ninth_commit^" "$ninth_commit" -- "$ninth_file" |
    perl -ne 'print "$_\n" for /^@@ -\S+ \+(\d+)(?:,(\d+))? @@/ ? ($1 .. $1 + ($2 // 1) - 1) : ()')
  [[ -n $added ]] || { echo "no added lines found in $ninth_file"; exit 1; }
  export RULE=seventh EIGHTH=1
  unit_lines=$(candidates "$ninth_file" | fresh |
    awk -F'\t' 'NR == FNR { keep[$1] = 1; next } $2 in keep' <(echo "$added") -)
  drawn=$(
    pick control 1 "chuxiong-hn-mutants-9-$ninth_file" <<<"$unit_lines"
    pick other 1 "chuxiong-hn-mutants-9-$ninth_file" <<<"$unit_lines"
  )
  (( $(grep -c . <<<"$drawn") == 2 )) || { echo "too few candidate lines"; exit 1; }
  id=126
  while IFS=$'\t' read -r file _; do
    export "TEST_$id=$(test_of "$file")"
    id=$((id + 1))
  done <<<"$drawn"
  (( $(grep -c '^m[0-9]' "$table") == 125 )) || { echo "table does not hold 125 rows"; exit 1; }
  rows_from 126 <<<"$drawn" >> "$table"
  perl -i -pe 's/\.$/. m126-m127: ninth draw, a control and then an other line among the lines that the copy-back grant hold added to chx_ingress_grant.v, under the seventh rule./ if $. == 1' "$table"
  echo "$(( id - 126 )) mutants added to $table"
  exit 0
fi

# Eighth draw, after line data left the cores: a control and then an other line of each new unit
# of the line-data buffer and its codec, the W-port check, the line map, and the snoop slots that
# now form the buffer write commands, under the seventh rule.
eighth_units=(rtl/shell/chx_data_buf.v rtl/shell/chx_data_cmd.v rtl/shell/chx_data_merge.v
              rtl/shell/chx_data_read.v rtl/shell/chx_data_rows.v rtl/shell/chx_data_events.v
              rtl/shell/chx_data_test.v rtl/shell/chx_data_sweep.v rtl/shell/chx_ecc72_dec.v
              rtl/shell/chx_lockstep_wcheck.v rtl/core/chx_line_map.v rtl/core/chx_snoop_slots.v)
if grep -q '^m96\b' "$table"; then
  if grep -q '^m104\b' "$table"; then
    echo "$table already holds the eighth draw"
    exit 1
  fi
  export RULE=seventh EIGHTH=1
  drawn=$(
    for file in "${eighth_units[@]}"; do
      unit_lines=$(candidates "$file" | fresh)
      pick control 1 "chuxiong-hn-mutants-8-$file" <<<"$unit_lines"
      pick other 1 "chuxiong-hn-mutants-8-$file" <<<"$unit_lines"
    done
  )
  id=104
  while IFS=$'\t' read -r file _; do
    export "TEST_$id=$(test_of "$file")"
    id=$((id + 1))
  done <<<"$drawn"
  (( $(grep -c '^m[0-9]' "$table") == 103 )) || { echo "table does not hold 103 rows"; exit 1; }
  rows_from 104 <<<"$drawn" >> "$table"
  perl -i -pe 's/\.$/. m104-m'"$((id - 1))"': eighth draw, a control and then an other line of each unit of the line-data buffer and its decoder, the W-port check, the line map and the snoop slots, under the seventh rule./ if $. == 1' "$table"
  echo "$(( id - 104 )) mutants added to $table"
  exit 0
fi

# Seventh draw, over the units that still had no live row: chx_ingress.v, whose rows lost their
# lines or no longer build, chx_regs.v after the log split, and the wiring of chx_slice.v and the
# RAM wrapper. A control and then an other line of each, under the seventh rule, which can also
# leave a port open. The macro model under rtl/sim is no unit of the design and is not drawn.
seventh_units=(rtl/core/chx_ingress.v rtl/shell/chx_regs.v rtl/shell/chx_slice.v
               rtl/ram/chx_ram_sp_256x256.v)
if grep -q '^m88\b' "$table"; then
  if grep -q '^m96\b' "$table"; then
    echo "$table already holds the seventh draw"
    exit 1
  fi
  export RULE=seventh
  drawn=$(
    for file in "${seventh_units[@]}"; do
      unit_lines=$(candidates "$file" | fresh)
      pick control 1 "chuxiong-hn-mutants-7-$file" <<<"$unit_lines"
      pick other 1 "chuxiong-hn-mutants-7-$file" <<<"$unit_lines"
    done
  )
  id=96
  while IFS=$'\t' read -r file _; do
    export "TEST_$id=$(test_of "$file")"
    id=$((id + 1))
  done <<<"$drawn"
  (( $(grep -c '^m[0-9]' "$table") == 95 )) || { echo "table does not hold 95 rows"; exit 1; }
  rows_from 96 <<<"$drawn" >> "$table"
  perl -i -pe 's/\.$/. m96-m'"$((id - 1))"': seventh draw, a control and then an other line of chx_ingress.v, chx_regs.v, chx_slice.v and chx_ram_sp_256x256.v, with port connections among the candidates and an open port as a ninth operator./ if $. == 1' "$table"
  echo "$(( id - 96 )) mutants added to $table"
  exit 0
fi

# Sixth draw, after the write-back queue and the ingress and lockstep splits: a control and then an
# other line of each new unit still without a row of its own.
sixth_units=(rtl/core/chx_axi_wbq.v rtl/core/chx_ingress_pick.v rtl/core/chx_ingress_grant.v
             rtl/shell/chx_lockstep_events.v)
if grep -q '^m69\b' "$table"; then
  if grep -q '^m88\b' "$table"; then
    echo "$table already holds the sixth draw"
    exit 1
  fi
  drawn=$(
    for file in "${sixth_units[@]}"; do
      unit_lines=$(RULE=fourth candidates "$file" | fresh)
      pick control 1 "chuxiong-hn-mutants-6-$file" <<<"$unit_lines"
      pick other 1 "chuxiong-hn-mutants-6-$file" <<<"$unit_lines"
    done
  )
  id=88
  while IFS=$'\t' read -r file _; do
    export "TEST_$id=$(test_of "$file")"
    id=$((id + 1))
  done <<<"$drawn"
  (( $(grep -c '^m[0-9]' "$table") == 87 )) || { echo "table does not hold 87 rows"; exit 1; }
  rows_from 88 <<<"$drawn" >> "$table"
  perl -i -pe 's/\.$/. m88-m'"$((id - 1))"': sixth draw, a control and then an other line of chx_axi_wbq.v, chx_ingress_pick.v, chx_ingress_grant.v and chx_lockstep_events.v./ if $. == 1' "$table"
  echo "$(( id - 88 )) mutants added to $table"
  exit 0
fi

# Fifth draw, after the read queue and the tracker split: a control and then an other line of each
# unit still without a row of its own, or the one group it has. chx_ingress.v, chx_slice.v,
# chx_lockstep.v and chx_regs.v were being split at the time and are left out.
fifth_units=(rtl/core/chx_axi_rdq.v rtl/core/chx_axi_rdata.v rtl/core/chx_tracker_pool.v
             rtl/core/chx_tracker_match.v rtl/core/chx_tracker_check.v rtl/core/chx_tracker_look.v
             rtl/core/chx_tracker_first.v rtl/core/chx_tracker_port.v rtl/core/chx_sf_pipe.v
             rtl/core/chx_slice_core.v)
if grep -q '^m59\b' "$table"; then
  if grep -q '^m69\b' "$table"; then
    echo "$table already holds the fifth draw"
    exit 1
  fi
  drawn=$(
    for file in "${fifth_units[@]}"; do
      unit_lines=$(RULE=fourth candidates "$file" | fresh)
      pick control 1 "chuxiong-hn-mutants-5-$file" <<<"$unit_lines"
      pick other 1 "chuxiong-hn-mutants-5-$file" <<<"$unit_lines"
    done
  )
  id=69
  while IFS=$'\t' read -r file _; do
    export "TEST_$id=$(test_of "$file")"
    id=$((id + 1))
  done <<<"$drawn"
  (( $(grep -c '^m[0-9]' "$table") == 68 )) || { echo "table does not hold 68 rows"; exit 1; }
  rows_from 69 <<<"$drawn" >> "$table"
  perl -i -pe 's/\.$/. m69-m'"$((id - 1))"': fifth draw, a control and then an other line, where the unit has both, of chx_axi_rdq.v, chx_axi_rdata.v, chx_tracker_pool.v, chx_tracker_match.v, chx_tracker_check.v, chx_tracker_look.v, chx_tracker_first.v, chx_tracker_port.v, chx_sf_pipe.v and chx_slice_core.v./ if $. == 1' "$table"
  echo "$(( id - 69 )) mutants added to $table"
  exit 0
fi

# Fourth draw, over the units still without rows that were not being rewritten: a control and then
# an other line of each, or the one group it has. chx_ram_sp_256x256.v holds only its macro
# instance and has no candidate line.
fourth_units=(rtl/core/chx_ecc_enc.v rtl/core/chx_ecc_dec.v rtl/core/chx_plru.v rtl/core/chx_tag_array.v
              rtl/shell/chx_lockstep_cmp.v rtl/shell/chx_lockstep_tap.v rtl/ram/chx_tag_ram.v)
if grep -q '^m53\b' "$table"; then
  if grep -q '^m59\b' "$table"; then
    echo "$table already holds the fourth draw"
    exit 1
  fi
  drawn=$(
    for file in "${fourth_units[@]}"; do
      unit_lines=$(RULE=fourth candidates "$file" | fresh)
      pick control 1 "chuxiong-hn-mutants-4-$file" <<<"$unit_lines"
      pick other 1 "chuxiong-hn-mutants-4-$file" <<<"$unit_lines"
    done
  )
  id=59
  while IFS=$'\t' read -r file _; do
    export "TEST_$id=$(test_of "$file")"
    id=$((id + 1))
  done <<<"$drawn"
  (( $(grep -c '^m[0-9]' "$table") == 58 )) || { echo "table does not hold 58 rows"; exit 1; }
  rows_from 59 <<<"$drawn" >> "$table"
  perl -i -pe 's/\.$/. m59-m'"$((id - 1))"': fourth draw, a control and then an other line, where the unit has both, of chx_ecc_enc.v, chx_ecc_dec.v, chx_plru.v, chx_tag_array.v, chx_lockstep_cmp.v, chx_lockstep_tap.v and chx_tag_ram.v, with lines whose first operator is the equality flip now among the candidates./ if $. == 1' "$table"
  echo "$(( id - 59 )) mutants added to $table"
  exit 0
fi

# Third draw, after the tracker and the snoop slots were rewritten to match flits by sender and
# three rows of theirs lost their lines: 3 control and 3 other lines of those two files.
if grep -q '^m31\b' "$table"; then
  third_sources=(rtl/core/chx_tracker.v rtl/core/chx_snoop_slots.v)
  lines=$(candidates "${third_sources[@]}" | fresh)
  drawn=$(pick control 3 chuxiong-hn-mutants-3 <<<"$lines")
  drawn+=$'\n'$(pick other 3 chuxiong-hn-mutants-3 <<<"$lines")
  (( $(wc -l <<<"$drawn") == 6 )) || { echo "too few candidate lines"; exit 1; }
  id=53
  while IFS=$'\t' read -r file _; do
    export "TEST_$id=$(test_of "$file")"
    id=$((id + 1))
  done <<<"$drawn"
  (( $(grep -c '^m[0-9]' "$table") == 52 )) || { echo "table does not hold 52 rows"; exit 1; }
  rows_from 53 <<<"$drawn" >> "$table"
  perl -i -pe 's/\.$/. m53-m58: third draw, 3 control and then 3 other lines of chx_tracker.v and chx_snoop_slots.v after their rewrite./ if $. == 1' "$table"
  echo "$(( id - 53 )) mutants added to $table"
  exit 0
fi

drawn=$(
  for file in "${new_units[@]}"; do
    unit_lines=$(candidates "$file" | fresh)
    pick control 1 "$seed-$file" <<<"$unit_lines"
    pick other 1 "$seed-$file" <<<"$unit_lines"
  done
)
lines=$(candidates "${second_sources[@]}" | fresh | grep -vxF -f <(echo "$drawn"))
drawn+=$'\n'$(pick control 4 "$seed" <<<"$lines")
drawn+=$'\n'$(pick other 4 "$seed" <<<"$lines")

(( $(wc -l <<<"$drawn") == 2 * ${#new_units[@]} + 8 )) || { echo "too few candidate lines"; exit 1; }
id=31
while IFS=$'\t' read -r file _; do
  export "TEST_$id=$(test_of "$file")"
  id=$((id + 1))
done <<<"$drawn"
first_new=$(( $(grep -c '^m[0-9]' "$table") + 1 ))
(( first_new == 31 )) || { echo "table holds $((first_new - 1)) rows, expected 30"; exit 1; }
rows_from 31 <<<"$drawn" >> "$table"
perl -i -pe 's/^#.*/# Deliberate test bugs: one-line RTL faults, applied only to copies under build\/mutants. m01-m30: first draw, 15 control and 15 other lines of the core and shell units. m31-m44: second draw, a control and then an other line of each of the seven units added since. m45-m52: second draw, 4 control and then 4 other lines of every core and shell file except chx_slice_core.v./ if $. == 1' "$table"
echo "$(( id - 31 )) mutants added to $table"
