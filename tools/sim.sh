#!/usr/bin/env bash
# run one simulation: sim.sh FILELIST TOP SEED LOG [EXTRA...]
# extra words are plusargs (+name=value) or C sources for DPI-C
set -u
filelist=$1
top=$2
seed=$3
log=$4
shift 4
build=$(dirname "$log")
mkdir -p "$build"
cd "$(dirname "$0")/.." || exit 2
poppy sim --timescale 1ns/1ps -f "$filelist" --top "$top" --seed "$seed" \
  --cache "$build/cache" "$@" >"$log" 2>&1
