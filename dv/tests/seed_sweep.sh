#!/usr/bin/env bash
# usage: seed_sweep.sh <list> <name regex> <first> <count> [harness option ...]
set -u

list=${1:?usage: seed_sweep.sh <list> <name regex> <first> <count> [harness option ...]}
pattern=${2:?name regex missing}
first=${3:?first seed index missing}
count=${4:?seed count missing}
shift 4
extra=("$@")
jobs_max=${SPT_TEST_JOBS:-2}
limit=${SPT_TEST_TIMEOUT:-600}
log_dir=${SPT_SWEEP_DIR:-build/sweep}
mkdir -p "$log_dir"

if [[ ! -f $list ]]; then
  echo "FAIL $list: no such list"
  exit 1
fi

# harness lines only, so builds and the accuracy lines with their compare step are left out
names=()
commands=()
while IFS= read -r line || [[ -n $line ]]; do
  [[ $line =~ ^[[:space:]]*(#|$) || $line == barrier ]] && continue
  name=${line%%$'\t'*}
  command=${line#*$'\t'}
  [[ $name =~ $pattern ]] || continue
  [[ $command == ./obj_dir*/spt_harness\ * && $command != *'&&'* ]] || continue
  names+=("$name")
  commands+=("$command")
done < "$list"

if [[ ${#names[@]} -eq 0 ]]; then
  echo "FAIL no harness line of $list matches $pattern"
  exit 1
fi
harness=${commands[0]%% *}
if [[ ! -x $harness ]]; then
  echo "FAIL $harness: not built"
  exit 1
fi

# the seed is the line name and the index
run_one() {
  local name=$1 command=$2 seed=$3 status start=$SECONDS
  local log=$log_dir/$seed.log
  command=$(sed -E 's/ --seed=[^ ]+//' <<< "$command")
  command+=" ${extra[*]} --seed=$seed"
  echo "$command" > "$log"
  timeout --kill-after=10 "$limit" bash -c "$command" >> "$log" 2>&1 < /dev/null
  status=$?
  [[ $status -eq 124 ]] && echo "timed out after $limit s" >> "$log"
  if [[ $status -eq 0 ]] && grep -q '^PASS' "$log"; then
    echo "PASS $name $seed $((SECONDS - start)) s" | tee -a "$results"
  else
    echo "FAIL $name $seed $((SECONDS - start)) s, status $status, $log" | tee -a "$results"
  fi
}

results=$(mktemp)

for ((index = first; index < first + count; ++index)); do
  for slot in "${!names[@]}"; do
    while [[ $(jobs -rp | wc -l) -ge $jobs_max ]]; do
      wait -n
    done
    run_one "${names[$slot]}" "${commands[$slot]}" "${names[$slot]}_$index" &
  done
done
wait

passed=$(grep -c '^PASS' "$results")
failed=$(grep -c '^FAIL' "$results")

# user and system time of every run, taken in this shell because a subshell starts from zero
times > "$results"
cpu=$(awk 'NR == 2 { for (i = 1; i <= 2; ++i) { split($i, part, "m"); sum += part[1] * 60 + part[2] } printf "%d", sum }' "$results")
rm -f "$results"
echo "$passed passed, $failed failed, CPU $cpu s"
[[ $failed -eq 0 && $passed -gt 0 ]]
