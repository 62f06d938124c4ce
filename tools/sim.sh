#!/usr/bin/env bash
# usage: tools/sim.sh OUTDIR TOP SEED [sources, -f lists, C files, +plusargs]...
# the run passes only if the simulator exits 0 and the testbench printed a line starting with PASS
set -euo pipefail
out=$1
top=$2
seed=$3
shift 3
mkdir -p "$out"
log="$out/$top.$seed.log"
set +e
poppy sim --build-threads 1 --top "$top" --seed "$seed" -initreg "random:$seed" --cache "$out/cache" "$@" >"$log" 2>&1
rc=$?
set -e
if [ $rc -ne 0 ] || ! grep -q '^PASS' "$log"; then
  tail -n 40 "$log"
  echo "FAIL $top seed $seed (exit $rc, log $log)"
  exit 1
fi
grep '^PASS' "$log" | tail -n 1
