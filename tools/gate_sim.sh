#!/usr/bin/env bash
# usage: tools/gate_sim.sh OUTDIR TOP SEED LIMIT_S [netlist, cell models, sources, -f lists, C files, +plusargs]...
# a netlist run from unknown values: no register start values, specify blocks off, and a wall-clock limit
# the run passes only if the simulator exits 0 within the limit and the testbench printed a line starting with PASS
set -euo pipefail
out=$1
top=$2
seed=$3
limit=$4
shift 4
mkdir -p "$out"
log="$out/$top.gate.$seed.log"
start=$(date +%s)
set +e
timeout --signal=TERM --kill-after=30 "$limit" \
  poppy sim --top "$top" --seed "$seed" -nospecify --threads "${GATE_SIM_THREADS:-2}" --cache "$out/cache" "$@" >"$log" 2>&1
rc=$?
set -e
elapsed=$(($(date +%s) - start))
if [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
  tail -n 20 "$log"
  echo "FAIL $top gate-level: time-out after ${limit} s (log $log)"
  exit 1
fi
if [ $rc -ne 0 ] || ! grep -q '^PASS' "$log"; then
  tail -n 40 "$log"
  echo "FAIL $top gate-level seed $seed (exit $rc, ${elapsed} s, log $log)"
  exit 1
fi
echo "$(grep '^PASS' "$log" | tail -n 1) (${elapsed} s)"
