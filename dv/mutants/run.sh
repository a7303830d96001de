#!/usr/bin/env bash
# Runs each mutant of the table (or the ids given) on its own copy of the tree
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
limit=${MUTANT_TIMEOUT:-1200}
out=build/mutants
[[ -r $table ]] || { echo "no $table"; exit 1; }
mkdir -p "$out"
: > "$out/results.tsv"

# A mutant that breaks the build is no kill, so every copy is first
# elaborated with each file list that elaborates unmutated (the synthesis
# lists leave out the RAM macro models).
lint() {
  (cd "$1" && verilator --lint-only -Wno-fatal -Wno-lint -Wno-style -Irtl -f "$2") > /dev/null 2>&1
}
lists=()
for list in rtl/*.f; do
  lint . "$list" && lists+=("$list")
done
if (( ${#lists[@]} == 0 )); then
  echo "no file list elaborates unmutated"
  exit 1
fi
elaborates() {
  local list
  for list in "${lists[@]}"; do
    lint "$1" "$list" || return 1
  done
}

killed=0; survived=0; broken=0; timeout_count=0; untested=0
while IFS=$'\t' read -r id file line old new test; do
  [[ $id == \#* || $id == id ]] && continue
  [[ $# -gt 0 && " $* " != *" $id "* ]] && continue
  if [[ -z $test ]]; then
    result="no test"
  elif [[ "$(sed -n "${line}p" "$file")" != "$old" ]]; then
    result="line gone"
  else
    copy=$out/$id
    rm -rf "$copy"
    mkdir -p "$copy"
    tar --exclude=./build --exclude=./.git -cf - . | tar -xf - -C "$copy"
    NEW="$new" perl -i -pe 'if ($. == '"$line"') { $_ = $ENV{NEW} . "\n" }' "$copy/$file"
    if ! elaborates "$copy"; then
      result="build error"
    else
      timeout "$limit" make -C "$copy" "$test" > "$copy/run.log" 2>&1
      case $? in
        0) result="survived" ;;
        124) result="time-out" ;;
        *) result="killed" ;;
      esac
    fi
  fi
  case $result in
    killed) killed=$((killed + 1)) ;;
    survived) survived=$((survived + 1)) ;;
    time-out) timeout_count=$((timeout_count + 1)) ;;
    "no test") untested=$((untested + 1)) ;;
    *) broken=$((broken + 1)) ;;
  esac
  printf '%s\t%s\t%s\n' "$id" "${test:--}" "$result" | tee -a "$out/results.tsv"
done < "$table"

echo "$killed killed, $survived survived, $broken build error or line gone, $timeout_count time-out, $untested without test"
(( survived == 0 && broken == 0 && timeout_count == 0 && untested == 0 ))
