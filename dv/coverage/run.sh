#!/usr/bin/env bash
set -u

# with --collected the tests have already run and left their counts in <folder>/data
collected=0
if [[ ${1:-} == --collected ]]; then
  collected=1
  shift
fi
out=${1:?usage: run.sh [--collected] <folder> <variant>...}
shift
jobs_max=${COVERAGE_JOBS:-3}
limit=${SPT_TEST_TIMEOUT:-1200}
data=$out/data
logs=$out/logs
missing=0
tests=0

rm -f "$out/merged.dat"
if [[ $collected -eq 0 ]]; then
  rm -rf "$data" "$logs"
fi
mkdir -p "$data" "$logs"

run_one() {
  SPT_COVERAGE_FILE=$data/$1.dat timeout --kill-after=10 "$limit" bash -c "$2" > "$logs/$1.log" 2>&1 < /dev/null
  echo "$?" > "$logs/$1.status"
}

# top-level tests only, each pointed at the coverage harness of its build
names=()
for variant in "$@"; do
  list=dv/tests/$variant.list
  if [[ ! -f $list ]]; then
    echo "FAIL $list: no such list"
    exit 1
  fi
  while IFS=$'\t' read -r name command || [[ -n $name ]]; do
    [[ $name =~ ^[[:space:]]*(#|$) || $name == barrier ]] && continue
    [[ $command =~ ^\./obj_dir(_reduced)?/spt_harness[[:space:]] ]] || continue
    command="$out/obj_$variant/spt_harness ${command#* }"
    tests=$((tests + 1))
    names+=("$name")
    if [[ $collected -eq 1 ]]; then
      status=$(cat "build/tests/$name.status" 2> /dev/null || echo none)
      echo "$status" > "$logs/$name.status"
      continue
    fi
    while [[ $(jobs -rp | wc -l) -ge $jobs_max ]]; do
      wait -n
    done
    run_one "$name" "$command" &
  done < "$list"
done
wait

if [[ $tests -eq 0 ]]; then
  echo "FAIL no top-level tests in the lists"
  exit 1
fi

# a test's own verdict is shown but not judged here, while missing counts are
for name in "${names[@]}"; do
  status=$(cat "$logs/$name.status" 2> /dev/null || echo none)
  if [[ -s $data/$name.dat ]]; then
    echo "ran $name (exit $status)"
  else
    echo "FAIL $name: no coverage data (exit $status)"
    missing=$((missing + 1))
  fi
done

files=("$data"/*.dat)
if [[ ! -s ${files[0]} ]]; then
  echo "FAIL no coverage data to merge"
  exit 1
fi
verilator_coverage --write "$out/merged.dat" "${files[@]}" || exit 1

python3 dv/coverage/report.py --data "$out/merged.dat" --exclusions dv/coverage/exclusions.tsv \
  --cover dv/checkers/spt_core_cover.sv --unhit "$out/unhit.txt"
status=$?

if [[ $missing -gt 0 ]]; then
  echo "FAIL $missing of $tests tests left no coverage data"
  exit 1
fi
exit $status
