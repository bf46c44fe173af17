#!/usr/bin/env bash
# Runs each proof target in turn and prints its result and time. Any proof
# that does not pass, and any missing tool, fails the run.
set -uo pipefail

out=$1
shift
mkdir -p "$out"
limit=${FORMAL_TIMEOUT:-3600}  # seconds a target may take before it fails

status=0
for tool in yosys sby yosys-smtbmc yosys-abc yices-smt2 eqy python3 timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "formal: FAIL missing tool $tool"
    status=1
  fi
done
[ $status = 0 ] || exit 1

TIMEFORMAT='%R %U %S'
total_wall=0
total_cpu=0
for target in "$@"; do
  log=$out/$target.log
  { time timeout -k 10 "$limit" make --no-print-directory "$target" > "$log" 2>&1; } 2> "$out/$target.time"
  rc=$?
  read -r wall user system < "$out/$target.time"
  cpu=$(awk -v u="$user" -v s="$system" 'BEGIN { printf "%.0f", u + s }')
  wall=$(awk -v w="$wall" 'BEGIN { printf "%.0f", w }')
  total_wall=$((total_wall + wall))
  total_cpu=$((total_cpu + cpu))
  if [ $rc = 0 ]; then
    result=PASS
  elif [ $rc = 124 ] || [ $rc = 137 ]; then
    result="FAIL time-out after $limit s"
    status=1
  else
    result=FAIL
    status=1
  fi
  printf '%-20s %s  wall %5d s  cpu %5d s\n' "$target" "$result" "$wall" "$cpu"
  # the target's own lines, one a task
  grep -E '^(PASS|FAIL|ERROR|UNKNOWN|TIMEOUT)|: (PASS|FAIL|ERROR|UNKNOWN|TIMEOUT)' "$log" \
    | sed 's/^/    /'
done
printf '%-20s %s  wall %5d s  cpu %5d s\n' "formal" "$([ $status = 0 ] && echo PASS || echo FAIL)" \
  "$total_wall" "$total_cpu"
exit $status
