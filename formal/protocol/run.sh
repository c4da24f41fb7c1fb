#!/bin/sh
set -eu

here=$(cd "$(dirname "$0")" && pwd)
build=${MODEL_BUILD_DIR:-$(cd "$here/../.." && pwd)/build/model}
threads=${MODEL_THREADS:-2}
models="ak_msg ak_pipe"

for tool in rumur cc; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "run.sh: $tool not found" >&2
    exit 2
  fi
done
mkdir -p "$build"

# build NAME SOURCE
build() {
  rumur --quiet --threads "$threads" \
    --output "$build/$1.c" "$2"
  cc -O2 -mcx16 -o "$build/$1" "$build/$1.c" -lpthread
}

# check NAME: run the verifier, return its status, keep the log
check() {
  start=$(date +%s)
  status=0
  "$build/$1" >"$build/$1.log" 2>&1 || status=$?
  end=$(date +%s)
  states=$(sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$build/$1.log" | tail -n 1)
  echo "$1: status $status, ${states:-?} states, $((end - start)) s"
  return $status
}

failed=0

if [ "${1:-}" = "--negative" ]; then
  for model in $models; do
    switches=$(sed -n 's/^  \([A-Z_]*\): true;.*/\1/p' "$here/$model.m")
    for switch in $switches; do
      name="${model}_without_$(echo "$switch" | tr 'A-Z' 'a-z')"
      # the quarantine case needs a timeout and a set invalidation in one run
      # the reserve case needs a full tracker
      budget=1
      entries=2
      [ "$switch" = WRITEBACK_QUARANTINE_CHECK ] && budget=2
      [ "$switch" = WRITEBACK_RESERVED ] && entries=1
      sed -e "s/^  $switch: true;/  $switch: false;/" \
        -e "s/^  FAULT_BUDGET: 1;/  FAULT_BUDGET: $budget;/" \
        -e "s/^  GENERAL_ENTRIES: 2;/  GENERAL_ENTRIES: $entries;/" \
        "$here/$model.m" >"$build/$name.m"
      build "$name" "$build/$name.m"
      if check "$name"; then
        echo "$name: no violation found" >&2
        failed=1
      else
        grep -m 1 -A 2 'error trace for' "$build/$name.log" | tail -n 1
      fi
    done
  done
  exit $failed
fi

for model in $models; do
  build "$model" "$here/$model.m"
  if ! check "$model" || ! grep -q 'No error found' "$build/$model.log"; then
    grep -m 1 -A 2 'error trace for' "$build/$model.log" | tail -n 1 >&2 || true
    failed=1
  fi
done
exit $failed
