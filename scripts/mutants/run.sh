#!/usr/bin/env bash
# Mutant run
set -uo pipefail

table=dv/mutants/mutants.tsv
active=dv/mutants/active_units.txt
waivers=dv/mutants/waivers.txt
dir=build/mutants
timeout=600
jobs=4
make_command=${MAKE:-make}
sim_check=${SIM_CHECK:?SIM_CHECK must name the simulator build check}

while [ $# -gt 0 ]; do
  case $1 in
    --table) table=$2 ;;
    --active) active=$2 ;;
    --waivers) waivers=$2 ;;
    --dir) dir=$2 ;;
    --timeout) timeout=$2 ;;
    --jobs) jobs=$2 ;;
    *) echo "mutants: unknown option $1"; exit 2 ;;
  esac
  shift 2
done

root=$(pwd)
here=$(dirname "$0")

for file in "$table" "$active"; do
  if [ ! -f "$file" ]; then
    echo "mutants: FAILED, no $file"
    exit 1
  fi
done
rm -rf "$dir"
mkdir -p "$dir"

# Read the active units and the waivers
mapfile -t units < <(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' "$active" | awk '{print $1}')
declare -A waived
waiver_count=0
if [ -f "$waivers" ]; then
  while read -r id reason; do
    [ -z "$id" ] && continue
    case $id in \#*) continue ;; esac
    if [ -z "$reason" ]; then
      echo "mutants: FAILED, waiver $id has no reason"
      exit 1
    fi
    waived[$id]=$reason
    waiver_count=$((waiver_count + 1))
  done < "$waivers"
fi
if [ "$waiver_count" -gt 2 ]; then
  echo "mutants: FAILED, $waiver_count waivers where two at most are allowed"
  exit 1
fi
if [ ${#units[@]} -eq 0 ]; then
  echo "mutants: FAILED, $active lists no unit"
  exit 1
fi
echo "mutants: active units ${units[*]}"

is_active() {
  local unit
  for unit in "${units[@]}"; do
    [ "$unit" = "$1" ] && return 0
  done
  return 1
}

# Copy the tree without its build output
copy_tree() {
  mkdir -p "$1"
  tar -C "$root" --exclude=./build --exclude=./.git --warning=no-file-changed -cf - . | tar -C "$1" -xf -
}

# Run test targets in a tree, and tell pass, fail, timeout or none
run_tests() {
  local tree=$1 log=$2
  shift 2
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL "$make_command" -C "$tree" --no-print-directory -j2 \
    BUILD=build TEST_TIMEOUT="$timeout" "$@" > "$log" 2>&1
  local results=("$tree"/build/test/*.result)
  if [ ! -e "${results[0]}" ]; then
    echo none
    return
  fi
  local verdict=pass result name failing=()
  for result in "${results[@]}"; do
    [ "$(cat "$result")" = pass ] && continue
    name=${result%.result}
    if tail -1 "$name.log" | grep -q "^timed out$"; then
      [ "$verdict" = pass ] && verdict=timeout
    else
      verdict=fail
      failing+=("$(basename "$name")")
    fi
  done
  echo "$verdict ${failing[*]}"
}

# Keep the start and end of each test log of a tree and drop the rest
keep_logs() {
  local tree=$1 target=$2 log
  mkdir -p "$target"
  for log in "$tree"/build/test/*.log; do
    [ -e "$log" ] || continue
    { head -n 100 "$log"; echo "..."; tail -n 200 "$log"; } > "$target/$(basename "$log")"
  done
  rm -rf "$tree"
}

# Run one mutant: apply, build, test
run_mutant() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local work=$dir/$id status detail verdict failing
  copy_tree "$work/tree"
  if ! python3 "$here/apply.py" "$work/tree" "$file" "$line" "$old" "$new" > "$work/apply.log"; then
    status="line gone"
    detail="$file:$line no longer holds the drawn line"
  else
    read -r -a targets <<< "$test"
    read -r verdict failing <<< "$(run_tests "$work/tree" "$work/build.log" SIM_RUN="$sim_check" "${targets[@]}")"
    case $verdict in
      pass)
        rm -rf "$work/tree/build"
        read -r verdict failing <<< "$(run_tests "$work/tree" "$work/test.log" "${targets[@]}")"
        case $verdict in
          fail) status=killed; detail="caught by $failing" ;;
          pass) status=survived; detail="$test passed" ;;
          timeout) status="timed out"; detail="$test ran past $timeout s" ;;
          *) status=error; detail="$test recorded no result" ;;
        esac
        ;;
      none) status=error; detail="$test recorded no result" ;;
      *) status="does not build"; detail="build check of $failing failed" ;;
    esac
  fi
  keep_logs "$work/tree" "$work/logs"
  printf '%s\t%s\t%s\n' "$id" "$status" "$detail" > "$work.status"
  echo "mutants: $id ($unit, $file:$line) $status"
}

# Read the table
ids=()
declare -A row_unit row_file row_line row_operator row_old row_new row_test
while IFS=$'\t' read -r id unit class file line operator old new test; do
  case $id in \#*|id|'') continue ;; esac
  if [ -z "$test" ]; then
    echo "mutants: FAILED, row $id of $table not understood"
    exit 1
  fi
  ids+=("$id")
  row_unit[$id]=$unit
  row_file[$id]=$file
  row_line[$id]=$line
  row_operator[$id]=$operator
  row_old[$id]=$old
  row_new[$id]=$new
  row_test[$id]=$test
done < "$table"
if [ ${#ids[@]} -eq 0 ]; then
  echo "mutants: FAILED, $table holds no mutant"
  exit 1
fi

# Run the catching tests of the active units on an unchanged tree
declare -A baseline
for id in "${ids[@]}"; do
  is_active "${row_unit[$id]}" || continue
  test=${row_test[$id]}
  [ -n "${baseline[$test]:-}" ] && continue
  name=baseline-$(echo "$test" | tr ' ' '+')
  echo "mutants: $test on the unchanged tree"
  copy_tree "$dir/$name/tree"
  read -r -a targets <<< "$test"
  read -r "baseline[$test]" failing <<< "$(run_tests "$dir/$name/tree" "$dir/$name/test.log" "${targets[@]}")"
  keep_logs "$dir/$name/tree" "$dir/$name/logs"
  echo "mutants: $test on the unchanged tree: ${baseline[$test]}"
done

# Run the mutants of the active units
running=0
for id in "${ids[@]}"; do
  is_active "${row_unit[$id]}" || continue
  [ "${baseline[${row_test[$id]}]}" = pass ] || continue
  run_mutant "$id" "${row_unit[$id]}" "${row_file[$id]}" "${row_line[$id]}" \
    "${row_old[$id]}" "${row_new[$id]}" "${row_test[$id]}" &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

# Summarize
failed=0
declare -A totals
printf '%-4s %-8s %-17s %-16s %s\n' id unit operator result detail | tee "$dir/summary.txt"
for id in "${ids[@]}"; do
  unit=${row_unit[$id]}
  if ! is_active "$unit"; then
    status="not run"
    detail="unit not active"
  elif [ "${baseline[${row_test[$id]}]}" != pass ]; then
    status="not run"
    detail="${row_test[$id]} fails on the unchanged tree (${baseline[${row_test[$id]}]})"
    failed=1
  elif [ ! -f "$dir/$id.status" ]; then
    status=error
    detail="no result recorded"
    failed=1
  else
    IFS=$'\t' read -r _ status detail < "$dir/$id.status"
    case $status in
      killed) ;;
      survived)
        if [ -n "${waived[$id]:-}" ]; then
          status=waived
          detail=${waived[$id]}
        else
          failed=1
        fi
        ;;
      *) failed=1 ;;
    esac
  fi
  totals[$status]=$(( ${totals[$status]:-0} + 1 ))
  printf '%-4s %-8s %-17s %-16s %s\n' "$id" "$unit" "${row_operator[$id]}" "$status" "$detail" | tee -a "$dir/summary.txt"
done
for status in "${!totals[@]}"; do
  echo "mutants: $status ${totals[$status]}"
done | sort | tee -a "$dir/summary.txt"
if [ "$failed" -ne 0 ]; then
  echo "mutants: FAILED"
  exit 1
fi
echo "mutants: passed"
