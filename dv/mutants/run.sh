#!/usr/bin/env bash
# Runs the mutant table (or the ids given) and checks each row against its recorded outcome
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
out=build/mutants
record=0
if [[ ${1:-} == --record ]]; then
  record=1
  shift
fi
# Wall-clock limit of one run. The unmutated lockstep run (four simulations) passed 300 s on a
# machine loaded three times over, which made every lockstep row differ.
export MUTANT_TIMEOUT=${MUTANT_TIMEOUT:-900}

# every copy compiles into the same cache as this tree
export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
jobs=${MUTANT_JOBS:-$(( $(nproc) / 2 > 0 ? $(nproc) / 2 : 1 ))}
[[ -r $table ]] || { echo "no $table"; exit 1; }
rm -rf "$out"
mkdir -p "$out/logs"

# copy of the tree without builds
tree_copy() {
  rm -rf "$1"
  mkdir -p "$1"
  tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$1"
}

# Build the test's binaries first, so that a build error is told apart from a kill.
# The seconds taken by the build and by the run go to logs/NAME.time.
build_and_run() {
  local dir=$1 name=$2 target=$3 start status
  shift 3
  start=$SECONDS
  if ! make -C "$dir" BUILD=build JOBS=2 mutant-build MUTANT_TEST="$target" "$@" \
      >"$out/logs/$name.build.log" 2>&1; then
    echo "$((SECONDS - start)) 0" >"$out/logs/$name.time"
    echo "no longer builds"
    return
  fi
  echo -n "$((SECONDS - start)) " >"$out/logs/$name.time"
  start=$SECONDS
  timeout "$MUTANT_TIMEOUT" make -C "$dir" BUILD=build JOBS=2 "$target" "$@" >"$out/logs/$name.run.log" 2>&1
  status=$?
  echo "$((SECONDS - start))" >>"$out/logs/$name.time"
  case $status in
    0) echo "survived" ;;
    124) echo "time-out" ;;
    *) echo "killed by $target" ;;
  esac
}

# The line is found by its old text: at the recorded number, else the exact text nearest to it,
# else the same text with whitespace ignored. Anything else is a line gone.
locate() {
  local file=$1 line=$2 old=$3
  [[ -f $file ]] || return
  if [[ "$(sed -n "${line}p" "$file")" == "$old" ]]; then
    echo "$line"
    return
  fi
  OLD="$old" LINE="$line" perl -ne '
    BEGIN { ($want = $ENV{OLD}) =~ s/\s+//g }
    chomp;
    push @exact, $. if $_ eq $ENV{OLD};
    (my $bare = $_) =~ s/\s+//g;
    push @loose, $. if $bare eq $want;
    END {
      my @hits = @exact ? @exact : @loose;
      print((sort { abs($a - $ENV{LINE}) <=> abs($b - $ENV{LINE}) } @hits)[0], "\n") if @hits;
    }' "$file"
}

# file-name key of a test command
key() {
  tr -c 'a-zA-Z0-9\n' _ <<<"$1"
}

# unmutated run of a test command, on its own copy
run_base() {
  local name
  name=base.$(key "$1")
  read -r -a words <<<"$1"
  tree_copy "$out/$name"
  build_and_run "$out/$name" "$name" "${words[@]}" >"$out/$name.result"
  rm -rf "$out/$name"
  echo "unmutated $1: $(cat "$out/$name.result")"
}

run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 outcome=$7 result found
  read -r -a words <<<"$test"
  found=$(locate "$file" "$line" "$old")
  if [[ -z $found ]]; then
    result="line gone"
  else
    tree_copy "$out/$id"
    NEW="$new" perl -i -pe 'if ($. == '"$found"') { $_ = $ENV{NEW} . "\n" }' "$out/$id/$file"
    result=$(build_and_run "$out/$id" "$id" "${words[@]}")
    rm -rf "$out/$id"
  fi
  printf '%s\t%s\t%s\t%s\n' "$id" "$test" "$result" "$outcome" >"$out/$id.seen"
  printf '%s: %s (recorded: %s)\n' "$id" "$result" "${outcome:-nothing}"
}

# one queue entry: the unmutated run of a test command, or a row
run_job() {
  if [[ $1 == base ]]; then
    run_base "$7"
  else
    shift
    run_one "$@"
  fi
}
export -f tree_copy build_and_run locate key run_base run_one run_job
export out record

rows() {
  grep -v -e '^#' -e '^id	' "$table" | while IFS=$'\t' read -r id file line old new test outcome; do
    [[ $# -gt 0 && " $* " != *" $id "* ]] && continue
    if [[ -z $outcome && $record -eq 0 ]]; then
      echo "not run: $id has no recorded outcome" >&2
      continue
    fi
    printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' row "$id" "$file" "$line" "$old" "$new" "$test" "$outcome"
  done
}

# The unmutated runs go in the same queue as the rows, so no row waits for them. The slowest
# testbenches are started first, to keep the end of the run short.
rows "$@" >"$out/rows"
{
  cut -f7 "$out/rows" | sort -u | awk '{ printf "base\t\t\t\t\t\t%s\t\n", $0 }'
  cat "$out/rows"
} | awk -F'\t' '{ print ($7 ~ /^test-lockstep/ ? 0 : $7 ~ /^test-sf-pipe/ ? 1 : 2) "\t" NR "\t" $0 }' |
  sort -n -k1,1 -k2,2 | cut -f3- | tr '\t\n' '\0\0' |
  xargs -0 -r -n 8 -P "$jobs" bash -c 'run_job "$@"' _

# A row whose test fails unmutated proves nothing. A row recorded as a survivor with a reason
# (waived, or proved equivalent) may survive, every other row must end as recorded.
for seen in "$out"/m*.seen; do
  [[ -e $seen ]] || continue
  IFS=$'\t' read -r id test result outcome <"$seen"
  if [[ $result != "line gone" && $(cat "$out/base.$(key "$test").result") != survived ]]; then
    result="unit test fails unmutated"
  fi
  if [[ $result == "$outcome" || ($outcome == "survived, "* && $result == survived) ]]; then
    verdict=as-recorded
  else
    verdict=DIFFERS
  fi
  printf '%s\t%s\t%s\t%s\t%s\n' "$id" "$test" "$result" "$verdict" "$outcome" >"$out/$id.result"
done

cat "$out"/m*.result 2>/dev/null | sort -V >"$out/results.tsv"

# one line per row, recorded against seen, without the reason of a waiver
{
  printf '%-4s %-8s %-24s %-24s %s\n' id verdict recorded seen test
  while IFS=$'\t' read -r id test result verdict outcome; do
    outcome=${outcome%%:*}
    printf '%-4s %-8s %-24s %-24s %s\n' "$id" "${verdict/as-recorded/same}" "${outcome:-nothing}" "$result" "$test"
  done <"$out/results.tsv"
} | tee "$out/report.txt"
if ((record)); then
  awk -F'\t' -v OFS='\t' 'NR == FNR { result[$1] = $3; next }
    /^#/ { print; next }
    $1 == "id" { NF = 6; print $0, "outcome"; next }
    $1 in result {
      if (!(result[$1] == "survived" && $7 ~ /^survived, /)) $7 = result[$1]
      NF = 7; print; next
    }
    { print }' "$out/results.tsv" "$table" >"$out/table.tsv" && cp "$out/table.tsv" "$table"
  echo "outcomes written to $table"
fi
same=$(grep -c $'\tas-recorded\t' "$out/results.tsv")
differs=$(grep -c $'\tDIFFERS\t' "$out/results.tsv")
echo "mutants: $same passed, $differs failed"
((record || differs == 0)) || echo "rows marked DIFFERS: fix the test, or record what is seen with make mutants-record"
((record || (differs == 0 && same > 0)))
