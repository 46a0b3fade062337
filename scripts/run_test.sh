#!/usr/bin/env bash
# Run one test command and leave its verdict in DIR/NAME.result
# Usage: run_test.sh NAME DIR COMMAND...
set -u
name=$1
dir=$2
shift 2
log=$dir/$name.log
result=$dir/$name.result
limit=${TEST_TIMEOUT:-900}

mkdir -p "$dir/$name"
rm -f "$result"

# CPU time counts every process of the test, so it means something on a loaded machine too
TIMEFORMAT='%R %U %S'
{ time timeout "$limit" "$@" > "$log" 2>&1; } 2> "$dir/$name.time"
status=$?
read -r wall user kernel < "$dir/$name.time"
seconds=${wall%.*}
cpu=$(awk -v user="$user" -v kernel="$kernel" 'BEGIN { printf "%.0f", user + kernel }')

# Exit 0 alone is not enough, because a testbench that ends early also exits 0
if [ $status -eq 124 ]; then
  verdict="fail (time-out after $limit s)"
elif [ $status -ne 0 ]; then
  verdict="fail (exit $status)"
elif ! grep -qE '^TEST PASSED( |$)' "$log"; then
  verdict="fail (no TEST PASSED line)"
else
  verdict=pass
fi

echo "$verdict" > "$result"
if [ "$verdict" = pass ]; then
  echo "PASS $name ($seconds s, $cpu s cpu)"
else
  echo "FAIL $name ($seconds s, $cpu s cpu) ${verdict#fail }, see $log"
fi
