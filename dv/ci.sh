#!/usr/bin/env bash
# run lint, elab, formal, test, coverage and mutants; every step runs, and the last line totals them
set -u
cd "$(dirname "$0")/.."
logs=build/ci
mkdir -p "$logs"
rm -f "$logs"/*.log "$logs"/*.status "$logs"/*.times
cores=$(nproc)
start=$SECONDS

# a step writes its own log, then its exit code, seconds and CPU seconds beside it
step() {
  local name=$1
  shift
  local begin=$SECONDS
  times >"$logs/$name.times"
  "$@" >"$logs/$name.log" 2>&1
  local code=$?
  times >>"$logs/$name.times"
  # the second and fourth lines hold the CPU time of the shell's children
  local used
  used=$(tr 'ms' '  ' <"$logs/$name.times" | awk 'NR % 2 == 0 { t = $1 * 60 + $2 + $3 * 60 + $4; used = t - used }
    END { printf "%d", used }')
  echo "$code $((SECONDS - begin)) $used" >"$logs/$name.status"
  echo "done $name after $((SECONDS - begin)) s and $used CPU-s, exit $code"
}

# Every simulation, coverage build and run, proof task and mutant holds one of
# the job slots, one per core, while it runs, and starts on that slot's core,
# so the steps share the cores however many there are. The coverage build of
# the long rows holds none and starts at once on every core, because it and
# the coverage runs after it form the longest chain. Lint and elab take under
# a minute and hold none either.
# The test inputs are built first because test, coverage and mutants all load
# them.
step inputs make test-inputs
export JOB_SLOTS="$PWD/$logs/slots:$cores"
step coverage make coverage COV_TOP_JOBS="$cores" &
step test make test &
step formal make -k -j"$cores" formal &
{
  step lint make lint
  step elab make elab
  step mutants make mutants JOBS="$cores"
} &
wait
if ! grep -q '^0 ' "$logs/inputs.status"; then
  echo "=== inputs (test and coverage fail without them)"
  cat "$logs/inputs.log"
fi

passed=0
failed=0
failed_steps=""
read -r _ _ cpu_total <"$logs/inputs.status" || cpu_total=0
for name in lint elab formal test coverage mutants; do
  echo "=== $name"
  cat "$logs/$name.log"
  read -r code seconds used <"$logs/$name.status" || code=missing seconds=0 used=0
  if [ "$code" = 0 ]; then
    echo "STEP PASS $name ($seconds s, $used CPU-s)"
  else
    echo "STEP FAIL $name (exit $code, $seconds s, $used CPU-s)"
    failed_steps="$failed_steps $name"
  fi
  cpu_total=$((cpu_total + used))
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

echo "ci took $(((SECONDS - start) / 60)) min $(((SECONDS - start) % 60)) s on $cores cores, $((cpu_total / 60)) CPU-min"
[ -n "$failed_steps" ] && echo "failed steps:$failed_steps"
echo "$passed passed, $failed failed"
[ -z "$failed_steps" ]
