#!/usr/bin/env bash
# usage: run_list.sh SIM LIST KNOWN_ISSUES LOG_DIR PARALLEL QPP_TABLE
set -u
sim=$1
list=$2
known=$3
logs=$4
parallel=$5
qpp=$6

rm -rf "$logs"
mkdir -p "$logs"

# test seed jobs
grep -v '^[[:space:]]*\(#\|$\)' "$list" | awk '{ print $1, $2, $3 }' > "$logs/list.txt"

xargs -P "$parallel" -L 1 sh -c \
  'timeout 900 "$0" +TEST=$1 +SEED=$2 +JOBS=$3 +verilator+seed+$2 +verilator+rand+reset+2 \
     +STN_QPP_TABLE='"$qpp"' +verilator+coverage+file+'"$logs"'/$1_$2.cov.dat \
     > '"$logs"'/$1_$2.log 2>&1; true' "$sim" < "$logs/list.txt"

passed=0
failed=0
known_failed=0
while read -r test seed jobs; do
  log="$logs/${test}_${seed}.log"
  if grep -q "^TEST $test SEED $seed: PASS" "$log"; then
    passed=$((passed + 1))
    if grep -q "^$test $seed " "$known" 2>/dev/null; then
      echo "TEST $test SEED $seed: PASS (listed as a known issue, the entry can go)"
    fi
    continue
  fi
  grep -q "^TEST $test SEED $seed: FAIL" "$log" || echo "TEST $test SEED $seed: FAIL (no verdict, see $log)"
  grep -m 1 "^TEST $test SEED $seed: FAIL" "$log"
  grep -m 5 "^CASE" "$log"
  if grep -q "^$test $seed " "$known" 2>/dev/null; then
    echo "  known issue: $(grep "^$test $seed " "$known" | cut -d' ' -f3-)"
    known_failed=$((known_failed + 1))
  else
    failed=$((failed + 1))
  fi
done < "$logs/list.txt"

cat "$logs"/*.log | awk '/^COVER / { hits[$2] += $3 } END { for (c in hits) print c, hits[c] }' \
  | sort > "$logs/../cover.txt"
echo "$known_failed known issues failed as listed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
