#!/usr/bin/env bash
# run lint, elab, formal, test, coverage and mutants; every step runs, and the last line totals them
set -u
cd "$(dirname "$0")/.."
logs=build/ci
mkdir -p "$logs"
rm -f "$logs"/*.log "$logs"/*.status
half=$(($(nproc) / 2))
[ "$half" -ge 1 ] || half=1
start=$SECONDS

# a step writes its own log, then its exit code and seconds beside it
step() {
  local name=$1
  shift
  local begin=$SECONDS
  "$@" >"$logs/$name.log" 2>&1
  local code=$?
  echo "$code $((SECONDS - begin))" >"$logs/$name.status"
  echo "done $name after $((SECONDS - begin)) s, exit $code"
}

# Test and coverage draw their jobs from one set of slots, one per core, so
# that the cores stay busy until both end. Formal starts beside them on six
# jobs, because its longest proof takes minutes, and lint, elab and mutants
# run in turn on two. The test inputs are built first because test and
# coverage both load them.
step inputs make test-inputs
export JOB_SLOTS="$PWD/$logs/slots:$(nproc)"
step coverage make coverage COV_TOP_JOBS="$half" &
step test make test &
step formal make -j6 formal &
{
  step lint make lint
  step elab make elab
  step mutants make mutants JOBS=2
} &
wait
if ! grep -q '^0 ' "$logs/inputs.status"; then
  echo "=== inputs (test and coverage fail without them)"
  cat "$logs/inputs.log"
fi

passed=0
failed=0
failed_steps=""
for name in lint elab formal test coverage mutants; do
  echo "=== $name"
  cat "$logs/$name.log"
  read -r code seconds <"$logs/$name.status" || code=missing seconds=0
  if [ "$code" = 0 ]; then
    echo "STEP PASS $name ($seconds s)"
  else
    echo "STEP FAIL $name (exit $code, $seconds s)"
    failed_steps="$failed_steps $name"
  fi
  case $name in
    lint | elab | formal)
      if [ "$code" = 0 ]; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
      ;;
    *)
      line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$logs/$name.log" | tail -1)
      if [ -z "$line" ]; then
        echo "STEP FAIL $name: no summary line"
        failed=$((failed + 1))
        [ "$code" = 0 ] && failed_steps="$failed_steps $name"
        continue
      fi
      passed=$((passed + $(echo "$line" | cut -d' ' -f1)))
      failed=$((failed + $(echo "$line" | cut -d' ' -f3)))
      ;;
  esac
done

echo "ci took $(((SECONDS - start) / 60)) min $(((SECONDS - start) % 60)) s"
[ -n "$failed_steps" ] && echo "failed steps:$failed_steps"
echo "$passed passed, $failed failed"
[ -z "$failed_steps" ]
