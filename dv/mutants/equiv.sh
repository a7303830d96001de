#!/usr/bin/env bash
# Proves rows of the mutant table equivalent: each row's fault is applied to a renamed copy of its
# file, and dv/mutants/equiv/<id>.sby compares that copy with the unmutated unit from reset
set -uo pipefail
cd "$(dirname "$0")/../.."

table=dv/mutants/mutants.tsv
out=build/mutant-equiv
(( $# > 0 )) || { echo "usage: $0 id..."; exit 1; }
command -v sby >/dev/null || { echo "sby not found"; exit 1; }

failed=0
for id in "$@"; do
  row=$(awk -F'\t' -v id="$id" '$1 == id' "$table")
  [[ -n $row ]] || { echo "$id: no such row"; failed=$((failed + 1)); continue; }
  IFS=$'\t' read -r _ file line old new _ <<<"$row"
  [[ -f dv/mutants/equiv/$id.sby ]] || { echo "$id: no proof"; failed=$((failed + 1)); continue; }

  # the row's line, at its number or else the same text nearest to it
  found=$(OLD="$old" LINE="$line" perl -ne 'chomp; push @hits, $. if $_ eq $ENV{OLD};
    END { print((sort { abs($a - $ENV{LINE}) <=> abs($b - $ENV{LINE}) } @hits)[0], "\n") if @hits }' "$file")
  [[ -n $found ]] || { echo "$id: line gone"; failed=$((failed + 1)); continue; }

  module=$(basename "$file" .v)
  rm -rf "${out:?}/$id"
  mkdir -p "$out/$id"
  NEW="$new" perl -pe 'if ($. == '"$found"') { $_ = $ENV{NEW} . "\n" } s/^module '"$module"'\b/module '"$module"'_mutant/' \
    "$file" >"$out/$id/mutant.v"
  TMPDIR=/tmp sby -f -d "$out/$id/work" "dv/mutants/equiv/$id.sby" >"$out/$id.log" 2>&1
  status=$(cut -d' ' -f1 "$out/$id/work/status" 2>/dev/null)
  echo "$id: ${status:-no status}"
  [[ $status == PASS ]] || failed=$((failed + 1))
done
echo "equivalence proofs: $(( $# - failed )) passed, $failed failed"
(( failed == 0 ))
