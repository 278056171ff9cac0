#!/usr/bin/env bash
set -u

[[ $# -gt 0 ]] || { echo "usage: run_tests.sh <list>..."; exit 1; }
limit=${SPT_TEST_TIMEOUT:-600}
# builds of the harness and the unit testbenches take longer on a loaded machine
build_limit=${SPT_BUILD_TIMEOUT:-2400}
known_list=dv/tests/known_issues.list
log_dir=build/tests

passed=0
failed=0
known=0
tests=0
mkdir -p "$log_dir" ${SPT_COVERAGE_DIR:+"$SPT_COVERAGE_DIR"}

for list in "$@"; do
  if [[ ! -f $list ]]; then
    echo "FAIL $list: no such list"
    echo "0 passed, 1 failed"
    exit 1
  fi
done

is_known() {
  [[ -f $known_list ]] && awk -v name="$1" '$1 == name { found = 1 } END { exit !found }' "$known_list"
}

jobs_max=${SPT_TEST_JOBS:-$(nproc)}
names=()

# a step beside the tests hands its slots over when it ends and writes SPT_TEST_MORE_AFTER
slots() {
  if [[ -n ${SPT_TEST_MORE_AFTER:-} && -f $SPT_TEST_MORE_AFTER ]]; then
    echo $((jobs_max + ${SPT_TEST_MORE_JOBS:-0}))
  else
    echo "$jobs_max"
  fi
}

# a harness built with coverage writes its counts to SPT_COVERAGE_FILE, one file a test
run_one() {
  local seconds=$limit
  [[ $2 == make\ * ]] && seconds=$build_limit
  if [[ -n ${SPT_COVERAGE_DIR:-} ]]; then
    export SPT_COVERAGE_FILE=$SPT_COVERAGE_DIR/$1.dat
    rm -f "$SPT_COVERAGE_FILE"
  fi
  local start=$SECONDS status user system TIMEFORMAT='%U %S'
  { time timeout --kill-after=10 "$seconds" bash -c "$2" > "$log_dir/$1.log" 2>&1 < /dev/null; } 2> "$log_dir/$1.times"
  status=$?
  echo "$((SECONDS - start))" > "$log_dir/$1.seconds"
  read -r user system < "$log_dir/$1.times"
  awk -v user="$user" -v kernel="$system" 'BEGIN { printf "%.0f\n", user + kernel }' > "$log_dir/$1.cpu"
  rm -f "$log_dir/$1.times"
  if [[ $status -eq 124 ]]; then
    echo "timed out after $seconds s" >> "$log_dir/$1.log"
  fi
  echo "$status" > "$log_dir/$1.status"
}

# report every line in list order, with its wall-clock and CPU seconds
report() {
  local name status times
  wait
  for name in "${names[@]}"; do
    status=$(cat "$log_dir/$name.status" 2> /dev/null || echo 1)
    times="$(cat "$log_dir/$name.seconds" 2> /dev/null || echo -) s, CPU $(cat "$log_dir/$name.cpu" 2> /dev/null || echo -) s"
    if [[ $status -eq 0 ]] && is_known "$name"; then
      echo "FIXED $name ($times)"
      failed=$((failed + 1))
    elif [[ $status -eq 0 ]]; then
      echo "PASS $name ($times)"
      passed=$((passed + 1))
    elif is_known "$name"; then
      echo "KNOWN $name ($times)"
      known=$((known + 1))
    else
      echo "FAIL $name ($times)"
      failed=$((failed + 1))
    fi
  done
  names=()
}

# Builds go first, the harness ahead of the unit benches, then tests by the elements that they
# submit, with the harness's defaults. A run that is compared with the same load and the hog idle
# counts twice, and so does a line that repeats its run under a second set of initial values. A run
# held to windows submits at least a window's worth, about 8 cycles an element.
weight() {
  local elements=64 jobs=2 tenants=1 runs=1 least=0
  case $1 in
    make\ -s\ harness* | make\ harness*)
      echo 3000000
      return
      ;;
    make\ *)
      echo 2000000
      return
      ;;
  esac
  [[ $1 =~ --elems=([0-9]+) ]] && elements=${BASH_REMATCH[1]}
  [[ $1 =~ --jobs=([0-9]+) ]] && jobs=${BASH_REMATCH[1]}
  [[ $1 =~ --tenants=([0-9]+) ]] && tenants=${BASH_REMATCH[1]}
  [[ $1 =~ --require-latency= ]] && runs=2
  [[ $1 =~ --port-compare= ]] && runs=$((runs * 2))
  [[ $1 =~ --window=([0-9]+) ]] && least=$((BASH_REMATCH[1] / 8))
  elements=$((elements * jobs * tenants))
  echo $(((elements > least ? elements : least) * runs))
}

# A test after a barrier waits for the lines before it that build what it runs: a harness folder
# for its harness build, build/unit/<unit> for that unit's line. A test that names neither waits
# for every line of its own list before the barrier.
builder() {
  local index
  for index in "${!names[@]}"; do
    [[ ${phases[$index]} -lt $2 ]] || continue
    case ${commands[$index]} in
      *"harness VARIANT=$1"*) echo "${names[$index]}" ;;
      *"unit UNIT=$1"*) echo "${names[$index]}" ;;
    esac
  done
}

needs() {
  local command=${commands[$1]} phase=${phases[$1]} found='' index
  [[ $phase -gt 0 ]] || return 0
  if [[ $command =~ (^|[[:space:]/])obj_dir_reduced/ ]]; then
    found=$(builder reduced "$phase")
  elif [[ $command =~ (^|[[:space:]])\./obj_dir/ ]]; then
    found=$(builder array "$phase")
  elif [[ $command =~ build/unit/([A-Za-z0-9_]+)/ ]]; then
    found=$(builder "${BASH_REMATCH[1]}" "$phase")
  fi
  if [[ -z $found ]]; then
    for index in "${!names[@]}"; do
      [[ ${phases[$index]} -lt $phase && ${sources[$index]} == "${sources[$1]}" ]] && found+=" ${names[$index]}"
    done
  fi
  echo $found
}

ready() {
  local name
  for name in ${requires[$1]}; do
    [[ -f $log_dir/$name.status ]] || return 1
  done
}

# longest first among the tests whose builds are done, so that the last test does not start late
launch() {
  local index order=() waiting=() next
  for index in "${!names[@]}"; do
    requires[$index]=$(needs "$index")
    order+=("$(weight "${commands[$index]}") $index")
  done
  waiting=($(printf '%s\n' "${order[@]}" | sort -s -k1,1nr | cut -d' ' -f2))
  while [[ ${#waiting[@]} -gt 0 ]]; do
    while [[ $(jobs -rp | wc -l) -ge $(slots) ]]; do
      wait -n
    done
    next=-1
    for index in "${!waiting[@]}"; do
      if ready "${waiting[$index]}"; then
        next=$index
        break
      fi
    done
    if [[ $next -lt 0 ]]; then
      # a build still runs, so wait for a job to end
      if [[ -z $(jobs -rp) ]]; then
        echo "FAIL tests left waiting for builds that never ran"
        failed=$((failed + 1))
        break
      fi
      wait -n
      continue
    fi
    index=${waiting[$next]}
    unset "waiting[$next]"
    waiting=("${waiting[@]}")
    run_one "${names[$index]}" "${commands[$index]}" &
  done
}

# every list is read first, and a barrier line starts a new phase of its list
read_list() {
  local line name command phase=0
  while IFS= read -r line || [[ -n $line ]]; do
    [[ $line =~ ^[[:space:]]*(#|$) ]] && continue
    if [[ $line == barrier ]]; then
      phase=$((phase + 1))
      continue
    fi
    tests=$((tests + 1))
    name=${line%%$'\t'*}
    command=${line#*$'\t'}

    # a line without a tab has no command
    if [[ $name == "$line" || ! $name =~ ^[A-Za-z0-9_.-]+$ ]]; then
      echo "FAIL malformed line: $line"
      failed=$((failed + 1))
      continue
    fi

    rm -f "$log_dir/$name.status" "$log_dir/$name.seconds" "$log_dir/$name.cpu"
    names+=("$name")
    commands+=("$command")
    phases+=("$phase")
    sources+=("$1")
  done < "$1"
}

commands=()
phases=()
sources=()
requires=()
for list in "$@"; do
  read_list "$list"
done
launch
report

if [[ $tests -eq 0 ]]; then
  echo "FAIL $*: no tests"
  failed=$((failed + 1))
fi

if [[ $known -gt 0 ]]; then
  echo "$known failed as known issues"
fi
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
