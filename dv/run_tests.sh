#!/usr/bin/env bash
set -u

list=${1:?usage: run_tests.sh <list>}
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

if [[ ! -f $list ]]; then
  echo "FAIL $list: no such list"
  echo "0 passed, 1 failed"
  exit 1
fi

is_known() {
  [[ -f $known_list ]] && awk -v name="$1" '$1 == name { found = 1 } END { exit !found }' "$known_list"
}

jobs_max=${SPT_TEST_JOBS:-$(nproc)}
names=()

# a harness built with coverage writes its counts to SPT_COVERAGE_FILE, one file a test
run_one() {
  local seconds=$limit
  [[ $2 == make\ * ]] && seconds=$build_limit
  if [[ -n ${SPT_COVERAGE_DIR:-} ]]; then
    export SPT_COVERAGE_FILE=$SPT_COVERAGE_DIR/$1.dat
    rm -f "$SPT_COVERAGE_FILE"
  fi
  local start=$SECONDS
  timeout --kill-after=10 "$seconds" bash -c "$2" > "$log_dir/$1.log" 2>&1 < /dev/null
  local status=$?
  echo "$((SECONDS - start))" > "$log_dir/$1.seconds"
  if [[ $status -eq 124 ]]; then
    echo "timed out after $seconds s" >> "$log_dir/$1.log"
  fi
  echo "$status" > "$log_dir/$1.status"
}

# report the finished phase in list order
report() {
  local name status
  wait
  for name in "${names[@]}"; do
    status=$(cat "$log_dir/$name.status" 2> /dev/null || echo 1)
    if [[ $status -eq 0 ]] && is_known "$name"; then
      echo "FIXED $name"
      failed=$((failed + 1))
    elif [[ $status -eq 0 ]]; then
      echo "PASS $name"
      passed=$((passed + 1))
    elif is_known "$name"; then
      echo "KNOWN $name"
      known=$((known + 1))
    else
      echo "FAIL $name"
      failed=$((failed + 1))
    fi
  done
  names=()
}

# builds first, the harness ahead of the unit benches, then tests by elements times jobs
weight() {
  local elements=64 jobs=1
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
  echo $((elements * jobs))
}

# start the phase longest first, so that its last test does not start late
launch() {
  local index order=()
  for index in "${!names[@]}"; do
    order+=("$(weight "${commands[$index]}") $index")
  done
  for index in $(printf '%s\n' "${order[@]}" | sort -s -k1,1nr | cut -d' ' -f2); do
    while [[ $(jobs -rp | wc -l) -ge $jobs_max ]]; do
      wait -n
    done
    run_one "${names[$index]}" "${commands[$index]}" &
  done
  commands=()
}

# tests between two barrier lines run side by side
commands=()
while IFS= read -r line || [[ -n $line ]]; do
  [[ $line =~ ^[[:space:]]*(#|$) ]] && continue
  if [[ $line == barrier ]]; then
    launch
    report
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

  rm -f "$log_dir/$name.status"
  names+=("$name")
  commands+=("$command")
done < "$list"
launch
report

if [[ $tests -eq 0 ]]; then
  echo "FAIL $list: no tests"
  failed=$((failed + 1))
fi

if [[ $known -gt 0 ]]; then
  echo "$known failed as known issues"
fi
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
