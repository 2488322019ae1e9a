#!/usr/bin/env bash
# Test summary
set -euo pipefail

results=$1
known_list=$2
make_status=$3

passed=0
failed=0
known=0

# Reason of a known failure, or nothing
known_reason() {
  [ -f "$known_list" ] || return 0
  awk -v name="$1" '$1 == name { $1 = ""; sub(/^ /, ""); print; exit }' "$known_list"
}

# Count the recorded results
for result in "$results"/*.result; do
  [ -e "$result" ] || continue
  name=$(basename "$result" .result)
  reason=$(known_reason "$name")
  if [ "$(cat "$result")" = pass ]; then
    passed=$((passed + 1))
    if [ -n "$reason" ]; then
      echo "summary: $name passes but is listed as a known failure"
    fi
  elif [ -n "$reason" ]; then
    known=$((known + 1))
    echo "summary: $name known failure ($reason)"
  else
    failed=$((failed + 1))
    echo "summary: $name failed"
  fi
done

# A target that stopped on an error counts as one failed test
if [ "$make_status" -ne 0 ]; then
  failed=$((failed + 1))
  echo "summary: a test target stopped with an error (make status $make_status)"
fi
if [ $((passed + failed + known)) -eq 0 ]; then
  failed=1
  echo "summary: no test ran"
fi

if [ "$known" -gt 0 ]; then
  echo "summary: known failures not counted: $known"
fi

# Add up the time of the jobs, and name the longest
times=("$results"/*.time)
if [ -e "${times[0]}" ]; then
  for time in "${times[@]}"; do
    echo "$(cat "$time") $(basename "$time" .time)"
  done | sort -rn | awk '
    { total += $1; if (NR <= 3) longest = longest (NR > 1 ? ", " : "") $2 " " $1 " s" }
    END { printf "summary: %d s of job time in %d jobs, longest %s\n", total, NR, longest }'
fi

# Add up the processor time of the jobs that recorded it
cpus=("$results"/*.cpu)
if [ -e "${cpus[0]}" ]; then
  cat "${cpus[@]}" | awk '{ total += $1 } END { printf "summary: %d s of processor time\n", total }'
fi
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
