#!/usr/bin/env bash
# run one simulation: sim.sh FILELIST TOP SEED LOG [EXTRA...]
# extra words: plusargs (+name=value), C sources, DPI-C libraries (*.so),
# and random-init:N for a random two-state start of every tmc_top instance
set -u
set -o pipefail
filelist=$1
top=$2
seed=$3
log=$4
shift 4
build=$(dirname "$log")
mkdir -p "$build"
cd "$(dirname "$0")/.." || exit 2
args=()
if [ "${SIM_LINT_ONLY:-0}" = 1 ]; then args+=(--lint-only); fi
for word in "$@"; do
  case "$word" in
    *.so) args+=(-sv_lib "${word%.so}") ;;
    random-init:*) args+=("--two-state=random:${word#random-init:}" --two-state-module tmc_top) ;;
    *) args+=("$word") ;;
  esac
done
# a run that floods its log with failures is cut at 64 MB; it has failed by then
poppy sim --timescale 1ns/1ps -f "$filelist" --top "$top" --seed "$seed" \
  --cache "$build/cache" "${args[@]}" 2>&1 | head -c 67108864 >"$log"
