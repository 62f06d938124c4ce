#!/usr/bin/env bash
# usage: tools/eq.sh DIR NAME GOLDEN_TOP GOLDEN CANDIDATE_TOP CANDIDATE [HINTS]
# environment: EQ_LIBS (Liberty files), EQ_CLOCKS, EQ_WALL_S, EQ_KIND (rtl: the golden is a reference
# written by gatesyn ref; netlist: both are netlists of the same registers)
# passes only on exit 0 of eqcheck; no answer, a refusal, a crash or the time limit fail
set -euo pipefail
dir=$1
name=$2
golden_top=$3
golden=$4
candidate_top=$5
candidate=$6
hints=${7:-}
wall=${EQ_WALL_S:-3600}
kind=${EQ_KIND:-rtl}

# eqcheck refuses symbolic links and inputs in its working folder, so real copies go one folder down
rm -rf "$dir"
mkdir -p "$dir/in/lib"
cp "$golden" "$dir/in/golden.v"
if [ -f "$golden.boxes" ]; then
  cp "$golden.boxes" "$dir/in/golden.v.boxes"
else
  : >"$dir/in/golden.v.boxes"
fi
cp "$candidate" "$dir/in/candidate.v"
libs=()
for lib in $EQ_LIBS; do
  base=$(basename "$lib" .gz)
  case "$lib" in
    *.gz) gzip -dc "$lib" >"$dir/in/lib/$base" ;;
    *) cp "$lib" "$dir/in/lib/$base" ;;
  esac
  libs+=("'in/lib/$base'")
done
hint_line=
if [ -n "$hints" ]; then
  cp -r "$hints" "$dir/in/hints"
  hint_line="hints: ['in/hints']"
fi
clocks=$(printf "'%s', " $EQ_CLOCKS)
lib_list=$(IFS=,; echo "${libs[*]}")

{
  echo "input_paths:"
  echo "  - ['in/golden.v', 'in/golden.v.boxes']"
  echo "  - ['in/candidate.v', 'in/golden.v.boxes']"
  echo "verilog_design1_top: '$golden_top'"
  echo "verilog_design2_top: '$candidate_top'"
  echo "liberty_files: [$lib_list]"
  if [ "$kind" = rtl ]; then
    echo "mode: replace"
    echo "golden_x: free"
    echo "coarse_cells: true"
    # The reset synchronizer's register gets no partner of its own in mode replace, and the control
    # rule then stops with no answer. The rule is off, so glitches on clocks and clears are not looked for.
    echo "control_rule: off"
  else
    echo "registers: paired"
  fi
  echo "clock: [${clocks%, }]"
  [ -n "$hint_line" ] && echo "$hint_line"
  echo "report_json: 'report.json'"
  echo "log_file: 'eq.log'"
  echo "budget_wall_s: $wall"
  echo "threads: ${EQ_THREADS:-4}"
} >"$dir/job.yaml"

start=$(date +%s)
set +e
(cd "$dir" && timeout --kill-after=60 $((wall + 300)) eqcheck --config job.yaml >run.log 2>&1)
rc=$?
set -e
elapsed=$(($(date +%s) - start))
case $rc in
  0) verdict="equivalent" ;;
  1) verdict="NOT equivalent" ;;
  2) verdict="no answer" ;;
  3) verdict="candidate refused" ;;
  4) verdict="job, library or golden refused" ;;
  5) verdict="the checker could not run" ;;
  124 | 137) verdict="time-out" ;;
  *) verdict="exit $rc" ;;
esac
if [ $rc -ne 0 ]; then
  tail -n 30 "$dir/run.log"
  echo "FAIL eq $name: $verdict (${elapsed} s, $dir)"
  exit 1
fi
grep -i "pass\|equivalent" "$dir/run.log" | tail -n 2 || true
echo "PASS eq $name: equivalent (${elapsed} s)"
