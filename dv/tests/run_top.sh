#!/usr/bin/env bash
# Runs the top-level test list: name, seed, plusargs (- for none), pass or known-fail, reason
set -u
sim=$1
list=$2
logs=$3
mkdir -p "$logs"
[ -x "$sim" ] || { echo "missing simulator $sim"; exit 1; }
[ -f "$list" ] || { echo "missing test list $list"; exit 1; }

passed=0
failed=0
bad=0
known=()
while read -r name seed plusargs expect reason; do
  case "$name" in ''|'#'*) continue ;; esac
  if [ -z "$expect" ] || { [ "$expect" != pass ] && [ "$expect" != known-fail ]; }; then
    echo "FAIL unparsed line for $name"
    bad=$((bad + 1))
    continue
  fi
  [ "$plusargs" = - ] && plusargs=
  log="$logs/${name}_$seed.log"
  timeout 600 "$sim" +test="$name" +seed="$seed" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    $plusargs >"$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q "^PASS $name\$" "$log"; then result=PASS; else result=FAIL; fi
  if [ "$expect" = known-fail ]; then
    if [ $result = PASS ]; then
      known+=("$name: known-fail now passes")
    else
      known+=("$name: fails as known ($reason)")
    fi
    continue
  fi
  echo "$result $name (seed $seed)"
  if [ $result = PASS ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    grep -m 5 -E "ERROR|Error|Assertion" "$log" | sed 's/^/    /'
  fi
done <"$list"

for line in "${known[@]}"; do echo "known-fail $line"; done
echo "$passed passed, $((failed + bad)) failed"
[ $((failed + bad)) -eq 0 ]
