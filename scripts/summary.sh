#!/usr/bin/env bash
# Summarize test results: summary.sh RESULT_DIR "TESTS" "KNOWN_FAIL"
set -uo pipefail
dir=$1
tests=$2
known=" $3 "
pass=0
fail=0
known_fail=0
for t in $tests; do
  status=$(cat "$dir/$t" 2>/dev/null || echo missing)
  if [ "$status" = 0 ]; then
    pass=$((pass + 1))
  elif [[ "$known" == *" $t "* ]]; then
    echo "KNOWN FAIL $t (listed in dv/known_fail.mk)"
    known_fail=$((known_fail + 1))
  else
    echo "FAIL $t ($status)"
    fail=$((fail + 1))
  fi
done
for t in $3; do
  if [ "$(cat "$dir/$t" 2>/dev/null)" = 0 ]; then
    echo "NOTE $t is listed as a known failure but passed"
  fi
done
echo "known issues: $known_fail tests failed as listed in dv/known_fail.mk"
echo "tests: $pass passed, $fail failed"
echo "$pass $fail" > "$dir/counts"
[ $fail -eq 0 ]
