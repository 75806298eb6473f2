#!/usr/bin/env bash
# Equivalence of two netlists
#
# Usage: tools/equiv_netlists.sh GOLDEN TOP CANDIDATE WORK_DIR BUDGET_S
#   Proves the netlist CANDIDATE (a routed netlist) equal to GOLDEN (the
#   synthesized netlist that was laid out) with eqcheck, register by register.
#   Only eqcheck's exit status 0 passes; the script exits with that status.

set -euo pipefail

if [ $# -ne 5 ]; then
  echo "equiv: usage: tools/equiv_netlists.sh GOLDEN TOP CANDIDATE WORK_DIR BUDGET_S" >&2
  exit 2
fi
golden=$1
top=$2
candidate=$3
work=$4
budget=$5

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
cell_libs="asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
fakeregfile_128x64.lib
fakeregfile_32x46.lib
fakeram7_256x32.lib"

for input in "$golden" "$candidate"; do
  if [ ! -e "$input" ]; then
    echo "equiv: missing input $input" >&2
    exit 2
  fi
done

# Lay out the work folder
# eqcheck refuses inputs in its working folder and paths through symbolic
# links, so every input is copied one folder below the real work folder.
rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")
echo "equiv: $top netlist against netlist, work folder $work"
for lib in $cell_libs; do
  name=${lib%.gz}
  case $lib in
    *.gz) gzip -dc "$lib_dir/$lib" > "$work/in/$name" ;;
    *) cp "$lib_dir/$lib" "$work/in/$name" ;;
  esac
done
cp "$golden" "$work/in/golden.v"
cp "$candidate" "$work/in/candidate.v"

# Write the job
# Layout sizes, buffers and moves cells but keeps every register, so the
# registers are paired one to one and only the logic between them is
# compared. The memory macros have no function in their libraries and
# are compared at their pins.
lib_list=$(printf "'in/%s', " $(cd "$work/in" && ls *.lib))
cat > "$work/job.yaml" <<EOF
input_paths:
  - ['in/golden.v']
  - ['in/candidate.v']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
registers: paired
golden_x: free
clock: ['clk']
budget_wall_s: $budget
threads: ${EQUIV_THREADS:-4}
budget_rss_gb: 12
report_json: 'report.json'
log_file: 'equiv.log'
EOF

# Prove
echo "equiv: proving $top, budget $budget s"
start=$(date +%s)
status=0
(cd "$work" && $EQUIVALENCE --config job.yaml) > "$work/eqcheck.out" 2>&1 || status=$?
elapsed=$(( $(date +%s) - start ))
tail -n 5 "$work/eqcheck.out"
case $status in
  0) echo "equiv: $top equivalent in $elapsed s" ;;
  1) echo "equiv: $top NOT equivalent after $elapsed s" ;;
  2) echo "equiv: $top undecided after $elapsed s" ;;
  *) echo "equiv: $top check did not run (exit $status) after $elapsed s" ;;
esac
echo "$status $elapsed" > "$work/result.txt"
exit $status
