#!/usr/bin/env bash
set -u

list=${1:?usage: run_tests.sh <list>}
limit=${SPT_TEST_TIMEOUT:-600}
known_list=dv/tests/known_issues.list
log_dir=build/tests

passed=0
failed=0
known=0
tests=0
mkdir -p "$log_dir"

if [[ ! -f $list ]]; then
  echo "FAIL $list: no such list"
  echo "0 passed, 1 failed"
  exit 1
fi

is_known() {
  [[ -f $known_list ]] && awk -v name="$1" '$1 == name { found = 1 } END { exit !found }' "$known_list"
}

while IFS= read -r line || [[ -n $line ]]; do
  [[ $line =~ ^[[:space:]]*(#|$) ]] && continue
  tests=$((tests + 1))
  name=${line%%$'\t'*}
  command=${line#*$'\t'}

  # a line without a tab has no command
  if [[ $name == "$line" || ! $name =~ ^[A-Za-z0-9_.-]+$ ]]; then
    echo "FAIL malformed line: $line"
    failed=$((failed + 1))
    continue
  fi

  timeout --kill-after=10 "$limit" bash -c "$command" > "$log_dir/$name.log" 2>&1 < /dev/null
  status=$?
  if [[ $status -eq 124 ]]; then
    echo "timed out after $limit s" >> "$log_dir/$name.log"
  fi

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
done < "$list"

if [[ $tests -eq 0 ]]; then
  echo "FAIL $list: no tests"
  failed=$((failed + 1))
fi

if [[ $known -gt 0 ]]; then
  echo "$known failed as known issues"
fi
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
