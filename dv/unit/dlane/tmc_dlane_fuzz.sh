#!/usr/bin/env bash
# Random streams through the parser, segment queue, copy engine and history,
# against the reference model. Outside the CI list.
#   dv/unit/dlane/tmc_dlane_fuzz.sh [FIRST_SEED] [COUNT] [JOBS_PER_SEED] [plusargs...]
# for example: dv/unit/dlane/tmc_dlane_fuzz.sh 1 4 4000 +page=4096 +style=0
set -u
cd "$(dirname "$0")/../../.." || exit 2
first=${1:-1}
count=${2:-4}
jobs=${3:-2000}
shift $(($# < 3 ? $# : 3))
build=${BUILD:-build}
sim=${SIM_RUN:-$PWD/tools/sim.sh}
make --no-print-directory "$build/dlane/libtmc_dlane_dpi.so" >/dev/null || exit 2
failed=0
for ((seed = first; seed < first + count; seed++)); do
  log=$build/dlane_fuzz/seed$seed.log
  "$sim" dv/unit/dlane/tmc_dlane_fuzz_tb.f tmc_dlane_fuzz_tb "$seed" "$log" \
    "$PWD/$build/dlane/libtmc_dlane_dpi.so" "+seed=$seed" "+jobs=$jobs" "$@"
  # assertion failures in the RTL fail the seed as well as the testbench's own checks
  if grep -q '^TEST PASSED' "$log" && ! grep -q 'ERROR' "$log"; then
    echo "seed $seed passed: $(grep -m1 'match sequences' "$log")"
  else
    echo "seed $seed FAILED, see $log"
    failed=1
  fi
done
exit $failed
