#!/usr/bin/env bash
set -uo pipefail

cd "$(dirname "$0")/.."
build_dir=${BUILD_DIR:-$(pwd)/build/formal}
jobs=${JOBS:-1}
# Every task has this many seconds, well inside the CI budget.
task_limit=${TASK_LIMIT:-1800}
mkdir -p "$build_dir"

command -v sby > /dev/null || { echo "formal: sby is not on PATH"; exit 1; }

# Yosys's abc can hang when TMPDIR is long.
export TMPDIR=/tmp

# TASK LIST
# One line per task, as the .sby file and the task name. A file whose tasks
# carry the tag default contributes only those. The others are run by hand.
tasks=()
while read -r file; do
  names=$(cd "$(dirname "$file")" && sby --dumpdefaults "$(basename "$file")" 2> /dev/null)
  for name in ${names:-""}; do
    tasks+=("$file $name")
  done
  [[ -n $names ]] || tasks+=("$file")
done < <(find formal -name '*.sby' | sort)
[[ ${#tasks[@]} -gt 0 ]] || { echo "formal: no .sby files under formal/"; exit 1; }

# ONE TASK
# Only a clean exit with a PASS line counts. An unknown, failed or timed out
# proof is a failure.
run_task() {
  local file=$1 name=${2:-}
  local label workdir start status result
  label=$(basename "$file" .sby)${name:+:$name}
  workdir=$build_dir/$(basename "$file" .sby)${name:+_$name}
  start=$(date +%s)
  (cd "$(dirname "$file")" && timeout "$task_limit" sby -f -d "$workdir" "$(basename "$file")" $name) \
    > "$workdir.log" 2>&1
  status=$?
  if [[ $status -eq 0 ]] && grep -q 'DONE (PASS' "$workdir.log"; then
    result=PASS
  elif [[ $status -eq 124 ]]; then
    result="FAIL (time-out)"
  else
    result="FAIL (exit $status)"
  fi
  printf '%-28s %-16s %5ss  %s\n' "$label" "$result" "$(($(date +%s) - start))" "$workdir.log"
}
export -f run_task
export build_dir task_limit

printf '%s\n' "${tasks[@]}" | xargs -P "$jobs" -I{} bash -c 'run_task {}' > "$build_dir/summary.txt"

sort "$build_dir/summary.txt"
grep -v ' PASS ' "$build_dir/summary.txt" | awk '{ print $NF }' | while read -r log; do
  grep -E 'Assert failed|failed assertion|Unreached cover|ERROR' "$log" | head -n 10
done
passed=$(grep -c ' PASS ' "$build_dir/summary.txt")
failed=$((${#tasks[@]} - passed))
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
