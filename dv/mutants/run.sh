#!/usr/bin/env bash
# Runs each mutant of the table (or the ids given) on its own copy of the tree
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
out=build/mutants
export MUTANT_TIMEOUT=${MUTANT_TIMEOUT:-2400}
jobs=${MUTANT_JOBS:-$(( $(nproc) / 2 > 0 ? $(nproc) / 2 : 1 ))}
[[ -r $table ]] || { echo "no $table"; exit 1; }
mkdir -p "$out"
rm -f "$out"/*.result

# One mutant: find its line (by number, or by its unique text once the file has moved on),
# apply it to a copy, check that the copy still elaborates, then run the named test.
run_one() {
  local id=$1 file=$2 line=$3 old=$4 new=$5 test=$6 result copy scope
  if [[ -z $test || $test == - ]]; then
    result="no test"
  else
    if [[ "$(sed -n "${line}p" "$file")" != "$old" ]]; then
      line=$(grep -nxF -- "$old" "$file" | cut -d: -f1)
      [[ $(wc -w <<<"$line") -eq 1 ]] || line=
    fi
    if [[ -z $line ]]; then
      result="line gone"
    else
      copy=$out/$id
      rm -rf "$copy"
      mkdir -p "$copy"
      tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$copy"
      NEW="$new" perl -i -pe 'if ($. == '"$line"') { $_ = $ENV{NEW} . "\n" }' "$copy/$file"
      if [[ $file == rtl/core/* ]]; then
        scope=(-f rtl/chx_core.f --top-module chx_slice_core)
      else
        scope=(-f rtl/chx_hn_sim.f --top-module chx_hn)
      fi
      if ! (cd "$copy" && verilator --lint-only -Wno-fatal -Wno-lint -Wno-style -Irtl \
              "${scope[@]}") >"$copy/elab.log" 2>&1; then
        result="build error"
      else
        timeout "$MUTANT_TIMEOUT" make -C "$copy" BUILD=build JOBS=2 $test >"$copy/run.log" 2>&1
        case $? in
          0) result="survived" ;;
          124) result="time-out" ;;
          *) result="killed" ;;
        esac
      fi
    fi
  fi
  printf '%s\t%s\t%s\n' "$id" "${test:--}" "$result" | tee "$out/$id.result"
}
export -f run_one
export out

(verilator --lint-only -Wno-fatal -Wno-lint -Wno-style -Irtl -f rtl/chx_hn_sim.f \
  --top-module chx_hn) >/dev/null 2>&1 || { echo "the unmutated tree does not elaborate"; exit 1; }

grep -v -e '^#' -e '^id	' "$table" | while IFS=$'\t' read -r id file line old new test; do
  [[ $# -gt 0 && " $* " != *" $id "* ]] && continue
  printf '%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$file" "$line" "$old" "$new" "${test:--}"
done | xargs -0 -n 6 -P "$jobs" bash -c 'run_one "$@"' _

cat "$out"/*.result | sort > "$out/results.tsv"
count() { cut -f3 "$out/results.tsv" | grep -cx "$1"; }
killed=$(count killed); survived=$(count survived); untested=$(count "no test")
timeouts=$(count time-out); broken=$(( $(wc -l < "$out/results.tsv") - killed - survived - untested - timeouts ))
waived=$(grep -c '^# waived' "$table")
echo "$killed killed, $survived survived, $broken build error or line gone, $timeouts time-out, $untested without test, $waived waived"
(( survived <= waived && timeouts == 0 && untested == 0 ))
