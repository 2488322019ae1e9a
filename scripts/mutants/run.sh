#!/usr/bin/env bash
# Mutant run
set -uo pipefail

step=${1:-}
shift
table=dv/mutants/mutants.tsv
active=dv/mutants/active_units.txt
waivers=dv/mutants/waivers.txt
proved=dv/mutants/proved.txt
dir=build/mutants
timeout=600
make_command=${MAKE:-make}
argument=

while [ $# -gt 0 ]; do
  case $1 in
    --table) table=$2; shift ;;
    --active) active=$2; shift ;;
    --waivers) waivers=$2; shift ;;
    --proved) proved=$2; shift ;;
    --dir) dir=$2; shift ;;
    --timeout) timeout=$2; shift ;;
    -*) echo "mutants: unknown option $1"; exit 2 ;;
    *) argument=$1 ;;
  esac
  shift
done

root=$(pwd)
here=$(dirname "$0")

# Read a list of <id> <reason> lines into an associative array
read_reasons() {
  local file=$1 array=$2 id reason
  declare -n list=$array
  [ -f "$file" ] || return 0
  while read -r id reason; do
    [ -z "$id" ] && continue
    case $id in \#*) continue ;; esac
    if [ -z "$reason" ]; then
      echo "mutants: FAILED, $id in $file has no reason"
      exit 1
    fi
    list[$id]=$reason
  done < "$file"
}

# Read the table, the active units, the proved mutants and the waivers
read_inputs() {
  local file
  for file in "$table" "$active"; do
    if [ ! -f "$file" ]; then
      echo "mutants: FAILED, no $file"
      exit 1
    fi
  done
  mapfile -t units < <(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' "$active" | awk '{print $1}')
  if [ ${#units[@]} -eq 0 ]; then
    echo "mutants: FAILED, $active lists no unit"
    exit 1
  fi

  declare -gA waived proven
  read_reasons "$waivers" waived
  read_reasons "$proved" proven
  if [ ${#waived[@]} -gt 2 ]; then
    echo "mutants: FAILED, ${#waived[@]} waivers where two at most are allowed"
    exit 1
  fi

  ids=()
  declare -gA row_unit row_file row_line row_operator row_old row_new row_test
  local id unit class file line operator old new test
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

  # Check that each listed mutant is a row, and that none is both proved and waived
  for id in "${!waived[@]}" "${!proven[@]}"; do
    if [ -z "${row_test[$id]:-}" ]; then
      echo "mutants: FAILED, $id is listed but is no row of $table"
      exit 1
    fi
  done
  for id in "${!proven[@]}"; do
    if [ -n "${waived[$id]:-}" ]; then
      echo "mutants: FAILED, $id is both proved and waived"
      exit 1
    fi
  done
}

is_active() {
  local unit
  for unit in "${units[@]}"; do
    [ "$unit" = "$1" ] && return 0
  done
  return 1
}

# Name of a catching test as one word
test_key() {
  echo "$1" | tr ' ' '+'
}

# Copy the tree without its build output
copy_tree() {
  mkdir -p "$1"
  tar -C "$root" --exclude=./build --exclude='./build-*' --exclude=./.git --warning=no-file-changed -cf - . \
    | tar -C "$1" -xf -
}

# Run test targets in a tree one at a time, and tell pass, fail, timeout or none
run_tests() {
  local tree=$1 log=$2
  shift 2
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL "$make_command" -C "$tree" --no-print-directory -j1 \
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

# Print the active rows for make
step_list() {
  read_inputs > /dev/null || exit 1
  local id
  for id in "${ids[@]}"; do
    is_active "${row_unit[$id]}" || continue
    echo "$id=$(test_key "${row_test[$id]}")"
  done
}

# Print the proved mutants of the active units for make
step_proofs() {
  read_inputs > /dev/null || exit 1
  local id
  for id in "${ids[@]}"; do
    [ -n "${proven[$id]:-}" ] || continue
    is_active "${row_unit[$id]}" || continue
    echo "$id"
  done
}

# Stop the solver processes left in a proof folder. The formal tool starts
# its solvers in process groups of their own, which the time limit does not
# reach, so they are found by their working folder.
stop_strays() {
  local folder pid cwd
  folder=$(cd "$1" 2> /dev/null && pwd -P) || return 0
  for pid in $(ls /proc | grep -E '^[0-9]+$'); do
    cwd=$(readlink "/proc/$pid/cwd" 2> /dev/null) || continue
    case $cwd in
      "$folder"/*) kill "$pid" 2> /dev/null && echo "prove: stopped process $pid left in $cwd" ;;
    esac
  done
}

# Run the equivalence proof of one mutant under the time limit
step_prove() {
  read_inputs > /dev/null || exit 1
  local id=$argument status verdict start
  if [ -z "${proven[$id]:-}" ]; then
    echo "mutants: FAILED, $id is not in $proved"
    exit 1
  fi
  echo "mutants: proving $id equivalent"
  start=$(date +%s)
  mkdir -p "$dir"
  PROVE_JOBS=${PROVE_JOBS:-1} timeout "$timeout" "$here/prove.sh" "$id" "$dir/prove" > "$dir/$id.prove.log" 2>&1
  status=$?
  case $status in
    0) verdict=proved ;;
    124)
      verdict="timed out"
      echo "prove: timed out after $timeout s" >> "$dir/$id.prove.log"
      stop_strays "$dir/prove/$id"
      ;;
    *) verdict=failed ;;
  esac
  echo "$verdict" > "$dir/$id.proof"
  echo $(( $(date +%s) - start )) > "$dir/$id.prove.time"
  echo "mutants: proof of $id $verdict in $(cat "$dir/$id.prove.time") s, log in $dir/$id.prove.log"
}

# Run one catching test on an unchanged tree
step_baseline() {
  local key=$argument name verdict failing start
  local -a targets
  name=baseline-$key
  read -r -a targets <<< "$(echo "$key" | tr '+' ' ')"
  echo "mutants: ${targets[*]} on the unchanged tree"
  start=$(date +%s)
  rm -rf "${dir:?}/$name"
  copy_tree "$dir/$name/tree"
  read -r verdict failing <<< "$(run_tests "$dir/$name/tree" "$dir/$name/test.log" "${targets[@]}")"
  keep_logs "$dir/$name/tree" "$dir/$name/logs"
  echo "$verdict" > "$dir/$name.status"
  echo $(( $(date +%s) - start )) > "$dir/$name.time"
  echo "mutants: ${targets[*]} on the unchanged tree: $verdict in $(cat "$dir/$name.time") s"
}

# Run one mutant: apply, build, test
step_mutant() {
  read_inputs > /dev/null || exit 1
  local id=$argument
  if [ -z "${row_test[$id]:-}" ]; then
    echo "mutants: FAILED, no row $id in $table"
    exit 1
  fi
  local unit=${row_unit[$id]} file=${row_file[$id]} line=${row_line[$id]} test=${row_test[$id]}
  local work=$dir/$id status detail verdict failing baseline start
  local -a targets
  start=$(date +%s)
  baseline=$(cat "$dir/baseline-$(test_key "$test").status" 2>/dev/null || echo none)
  if [ "$baseline" != pass ]; then
    printf '%s\t%s\t%s\n' "$id" "not run" "$test fails on the unchanged tree ($baseline)" > "$work.status"
    echo "mutants: $id not run, $test fails on the unchanged tree"
    return
  fi
  rm -rf "$work"
  copy_tree "$work/tree"
  if ! python3 "$here/apply.py" "$work/tree" "$file" "$line" "${row_old[$id]}" "${row_new[$id]}" \
    > "$work/apply.log"; then
    status="line gone"
    detail="$file:$line no longer holds the drawn line"
  else
    read -r -a targets <<< "$test"
    read -r verdict failing <<< "$(run_tests "$work/tree" "$work/build.log" SIM_RUN="$SIM_CHECK" "${targets[@]}")"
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
  echo $(( $(date +%s) - start )) > "$work.time"
  echo "mutants: $id ($unit, $file:$line) $status in $(cat "$work.time") s"
}

# Summarize every row of the table
step_summary() {
  read_inputs || exit 1
  local failed=0 id unit status detail proof
  declare -A totals
  printf '%-4s %-8s %-17s %-16s %s\n' id unit operator result detail | tee "$dir/summary.txt"
  for id in "${ids[@]}"; do
    unit=${row_unit[$id]}
    if ! is_active "$unit"; then
      status="not run"
      detail="unit not active"
    elif [ ! -f "$dir/$id.status" ]; then
      status=error
      detail="no result recorded"
      failed=1
    else
      IFS=$'\t' read -r _ status detail < "$dir/$id.status"
      proof=
      if [ -n "${proven[$id]:-}" ]; then
        proof=$(cat "$dir/$id.proof" 2> /dev/null || echo "not run")
      fi
      case $status in
        killed) ;;
        survived)
          if [ "$proof" = proved ]; then
            status=proved
            detail=${proven[$id]}
          elif [ -n "$proof" ]; then
            status="proof $proof"
            detail="$detail, and its equivalence proof did not pass"
            failed=1
          elif [ -n "${waived[$id]:-}" ]; then
            status=waived
            detail=${waived[$id]}
          else
            failed=1
          fi
          ;;
        *) failed=1 ;;
      esac
      if [ -n "$proof" ] && [ "$proof" != proved ] && [ "$status" = killed ]; then
        detail="$detail, but its listed equivalence proof is $proof"
        failed=1
      fi
    fi
    totals[$status]=$(( ${totals[$status]:-0} + 1 ))
    printf '%-4s %-8s %-17s %-16s %s\n' "$id" "$unit" "${row_operator[$id]}" "$status" "$detail" \
      | tee -a "$dir/summary.txt"
  done
  for status in "${!totals[@]}"; do
    echo "mutants: $status ${totals[$status]}"
  done | sort | tee -a "$dir/summary.txt"
  if [ "$failed" -ne 0 ]; then
    echo "mutants: FAILED"
    exit 1
  fi
  echo "mutants: passed"
}

case $step in
  list) step_list ;;
  proofs) step_proofs ;;
  prove) step_prove ;;
  check)
    read_inputs
    echo "mutants: active units ${units[*]}"
    ;;
  baseline) step_baseline ;;
  mutant)
    : "${SIM_CHECK:?SIM_CHECK must name the simulator build check}"
    step_mutant
    ;;
  summary) step_summary ;;
  *)
    echo "usage: run.sh list|proofs|check|summary [options]"
    echo "       run.sh prove [options] <id>"
    echo "       run.sh baseline [options] <catching test, targets joined by +>"
    echo "       run.sh mutant [options] <id>"
    exit 2
    ;;
esac
