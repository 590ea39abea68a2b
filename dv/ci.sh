#!/usr/bin/env bash
# run lint, elab, formal, test, coverage and mutants; every step runs, and the last line totals them
set -u
cd "$(dirname "$0")/.."
mkdir -p build/ci
passed=0
failed=0
failed_steps=""

step() {
  local name=$1
  shift
  echo "=== $name"
  # the step's own exit code, not tee's
  "$@" 2>&1 | tee "build/ci/$name.log"
  local code=${PIPESTATUS[0]}
  if [ "$code" -eq 0 ]; then
    echo "STEP PASS $name"
  else
    echo "STEP FAIL $name (exit $code)"
    failed_steps="$failed_steps $name"
  fi
  return "$code"
}

for name in lint elab; do
  if step "$name" make "$name"; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
done

if step formal make -j4 formal; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
# a proof known not to finish runs and counts as failed, without failing the step
known_proofs=$(grep -c '^KNOWN FAIL' build/ci/formal.log || true)
failed=$((failed + known_proofs))

for name in test coverage mutants; do
  step "$name" make "$name"
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "build/ci/$name.log" | tail -1)
  if [ -z "$line" ]; then
    echo "STEP FAIL $name: no summary line"
    failed=$((failed + 1))
    failed_steps="$failed_steps $name"
    continue
  fi
  passed=$((passed + $(echo "$line" | cut -d' ' -f1)))
  failed=$((failed + $(echo "$line" | cut -d' ' -f3)))
done

[ -n "$failed_steps" ] && echo "failed steps:$failed_steps"
echo "$passed passed, $failed failed"
[ -z "$failed_steps" ]
