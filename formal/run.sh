#!/usr/bin/env bash
set -uo pipefail

cd "$(dirname "$0")/.."
repo=$(pwd)
build_dir=${BUILD_DIR:-$repo/build/formal}
mkdir -p "$build_dir"

command -v sby > /dev/null || { echo "formal: sby is not on PATH"; exit 1; }

# Yosys's abc can hang when TMPDIR is long.
export TMPDIR=/tmp

mapfile -t jobs < <(find formal -name '*.sby' | sort)
if [[ ${#jobs[@]} -eq 0 ]]; then
  echo "formal: no .sby files under formal/"
  exit 1
fi

passed=0
failed=0
summary=()

for job in "${jobs[@]}"; do
  name=$(basename "$job" .sby)
  mapfile -t tasks < <(cd "$(dirname "$job")" && sby --dumptasks "$(basename "$job")" 2> /dev/null)
  if [[ ${#tasks[@]} -eq 0 ]]; then
    tasks=("")
  fi

  for task in "${tasks[@]}"; do
    label=$name${task:+:$task}
    workdir=$build_dir/$name${task:+_$task}
    log=$workdir.log
    start=$(date +%s)
    # Paths in a .sby file are relative to its own folder.
    (
      cd "$(dirname "$job")" || exit 1
      if [[ -n $task ]]; then
        sby -f -d "$workdir" "$(basename "$job")" "$task"
      else
        sby -f -d "$workdir" "$(basename "$job")"
      fi
    ) > "$log" 2>&1
    status=$?
    seconds=$(($(date +%s) - start))

    # Only a clean exit with a PASS line counts. An unknown or timed out
    # proof is a failure.
    if [[ $status -eq 0 ]] && grep -q 'DONE (PASS' "$log"; then
      result=PASS
      passed=$((passed + 1))
    else
      result="FAIL (exit $status)"
      failed=$((failed + 1))
      grep -E 'Assert failed|failed assertion|Unreached cover|summary:|ERROR' "$log" | head -n 20
    fi
    summary+=("$(printf '%-32s %-16s %5ss  %s' "$label" "$result" "$seconds" "$log")")
  done
done

echo
printf '%s\n' "${summary[@]}"
echo "$passed passed, $failed failed"
[[ $failed -eq 0 ]]
