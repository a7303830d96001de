#!/usr/bin/env bash
# Proves rows of the mutant table equivalent: each row's fault is applied to a renamed copy of its
# file, which dv/mutants/equiv/<id>.eqy or <id>.sby compares with the unmutated unit
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
out=build/mutant-equiv
(( $# > 0 )) || { echo "usage: $0 id..."; exit 1; }
command -v sby >/dev/null || { echo "sby not found"; exit 1; }
command -v eqy >/dev/null || { echo "eqy not found"; exit 1; }

failed=0
for id in "$@"; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  [[ -n $row ]] || { echo "$id: no such row"; failed=$((failed + 1)); continue; }
  IFS=$'\t' read -r _ file line old new _ <<<"$row"
  proof=$(ls dv/mutants/equiv/"$id".eqy dv/mutants/equiv/"$id".sby 2>/dev/null | head -1)
  [[ -n $proof ]] || { echo "$id: no proof"; failed=$((failed + 1)); continue; }

  # the row's line, at its number or else the same text nearest to it
  found=$(OLD="$old" LINE="$line" perl -ne 'chomp; push @hits, $. if $_ eq $ENV{OLD};
    END { print((sort { abs($a - $ENV{LINE}) <=> abs($b - $ENV{LINE}) } @hits)[0], "\n") if @hits }' "$file")
  [[ -n $found ]] || { echo "$id: line gone"; failed=$((failed + 1)); continue; }

  module=$(basename "$file" .v)
  rm -rf "${out:?}/$id"
  mkdir -p "$out/$id"
  NEW="$new" perl -pe 'if ($. == '"$found"') { $_ = $ENV{NEW} . "\n" } s/^module '"$module"'\b/module '"$module"'_mutant/' \
    "$file" >"$out/$id/mutant.v"

  # eqy leaves an empty file named PASS on success, sby a status line
  if [[ $proof == *.eqy ]]; then
    if TMPDIR=/tmp eqy -f -j 2 -d "$out/$id/work" "$proof" >"$out/$id.log" 2>&1; then
      [[ -e $out/$id/work/PASS ]] && status=PASS || status="no verdict"
    else
      status="eqy failed"
    fi
  else
    TMPDIR=/tmp sby -f -d "$out/$id/work" "$proof" >"$out/$id.log" 2>&1
    status=$(cut -d' ' -f1 "$out/$id/work/status" 2>/dev/null)
  fi
  echo "$id: ${status:-no status}"
  [[ $status == PASS ]] || failed=$((failed + 1))
done
echo "equivalence proofs: $(( $# - failed )) passed, $failed failed"
(( failed == 0 ))
