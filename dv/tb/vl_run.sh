#!/usr/bin/env bash
# usage: dv/tb/vl_run.sh BINARY OUTDIR SEED COVERAGE_FILE MIN_RECORDS [+plusargs]...
# passes only if the binary exits 0, the testbench printed a line starting with PASS, and that line
# counts at least MIN_RECORDS checked records
set -euo pipefail
binary=$1
out=$2
seed=$3
coverage=$4
min_records=$5
shift 5
mkdir -p "$out" "$(dirname "$coverage")"
rm -f "$coverage"
log="$out/run.$seed.log"
start=$(date +%s)
set +e
"$binary" +verilator+seed+"$seed" +verilator+rand+reset+2 +verilator+coverage+file+"$coverage" \
  "$@" >"$log" 2>&1
rc=$?
set -e
seconds=$(( $(date +%s) - start ))
pass=$(grep '^PASS' "$log" | tail -n 1 || true)
records=$(sed -n 's/^PASS .*, \([0-9]*\) records checked).*/\1/p' <<<"$pass")
if [ $rc -ne 0 ] || [ -z "$pass" ] || [ -z "$records" ] || [ "$records" -lt "$min_records" ] \
  || [ ! -s "$coverage" ]; then
  tail -n 40 "$log"
  echo "FAIL $(basename "$out") seed $seed (exit $rc, ${records:-no} records, ${seconds} s, log $log)"
  exit 1
fi
echo "$pass, ${seconds} s in Verilator"
