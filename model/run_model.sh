#!/bin/sh
# =============================================================================
# run_model.sh : run one model verifier and judge its log
# =============================================================================

name=$1
out=$2
limit=$3
log=$out/$name.log

command -v timeout > /dev/null || { echo "FAIL $name: timeout command missing"; exit 1; }
[ -x "$out/$name.bin" ] || { echo "FAIL $name: verifier missing"; exit 1; }

start=$(date +%s)
timeout "$limit" "$out/$name.bin" > "$log" 2>&1
rc=$?
took=$(( $(date +%s) - start ))

if [ $rc -eq 124 ]; then
  echo "FAIL $name: time-out after ${limit} s"
  exit 1
fi
if [ $rc -ne 0 ] || ! grep -q "No error found" "$log"; then
  reason=$(grep -A2 "error trace for" "$log" | sed -n 3p | sed 's/^[[:space:]]*//')
  echo "FAIL $name: exit $rc ${reason:-no verdict in log}"
  exit 1
fi

# a scenario the run never reached is a failure too
if grep -E "cover .* (hit 0 times|not hit)" "$log"; then
  echo "FAIL $name: cover not reached"
  exit 1
fi

summary=$(grep -E "^[[:space:]]*[0-9]+ states, [0-9]+ rules fired" "$log" | sed 's/^[[:space:]]*//')
if [ -z "$summary" ]; then
  echo "FAIL $name: no state count in log"
  exit 1
fi
echo "PASS $name: $summary (wall ${took} s)"
