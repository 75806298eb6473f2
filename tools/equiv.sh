#!/usr/bin/env bash
# Equivalence of a netlist to its source
#
# Usage: tools/equiv.sh FILE_LIST TOP NETLIST STAGES_DIR WORK_DIR BUDGET_S
#   Writes the reference of TOP from FILE_LIST and proves NETLIST equal to it
#   with eqcheck, guided by the stages of the synthesis run that made it.
#   EQUIV_BOXES in the environment names modules that both sides take as
#   black boxes, for a netlist that keeps them apart and proves them alone.
#   EQUIV_ELAB_TOP names the design in which TOP is a module kept apart, where
#   TOP takes its parameters from that design rather than its defaults.
#   EQUIV_PARAMETERS gives parameters of the design read from FILE_LIST (that
#   design where one is named, else TOP) as NAME=VALUE words, as the synthesis
#   run that made NETLIST was given them.
#   Only eqcheck's exit status 0 passes; the script exits with that status.

set -euo pipefail

if [ $# -ne 6 ]; then
  echo "equiv: usage: tools/equiv.sh FILE_LIST TOP NETLIST STAGES_DIR WORK_DIR BUDGET_S" >&2
  exit 2
fi
file_list=$1
top=$2
netlist=$3
stages=$4
work=$5
budget=$6

lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
cell_libs="asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
fakeregfile_128x64.lib
fakeregfile_32x46.lib
fakeram7_256x32.lib"

for input in "$file_list" "$netlist" "$stages"; do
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
echo "equiv: $top, work folder $work"
libs=()
for lib in $cell_libs; do
  name=${lib%.gz}
  case $lib in
    *.gz) gzip -dc "$lib_dir/$lib" > "$work/in/$name" ;;
    *) cp "$lib_dir/$lib" "$work/in/$name" ;;
  esac
  libs+=(--lib "$work/in/$name")
done
boxes=(--blackbox fakeregfile_128x64 --blackbox fakeregfile_32x46 --blackbox fakeram7_256x32)
for module in ${EQUIV_BOXES:-}; do
  boxes+=(--blackbox "$module")
done

# Copy the netlist without the modules taken as black boxes
awk -v names="${EQUIV_BOXES:-}" '
  BEGIN { count = split(names, list, " "); for (i = 1; i <= count; i++) boxed[list[i]] = 1 }
  /^module / { name = $2; sub(/\(.*/, "", name); skipping = (name in boxed); dropped += skipping }
  !skipping { print }
  /^endmodule/ { skipping = 0 }
  END { if (dropped != count) { print "equiv: " dropped " of " count " boxed modules found in the netlist" > "/dev/stderr"; exit 1 } }
' "$netlist" > "$work/in/net.v"
if [ -n "${EQUIV_BOXES:-}" ]; then
  echo "equiv: $EQUIV_BOXES taken as black boxes"
fi
cp -r "$stages" "$work/in/stages"

# Elaborate the source with its modules apart where some are black boxes
# The reference refuses a black box that takes a type parameter, so it is
# written from the elaborated source, whose modules take none. A module of a
# larger design is taken from that design's elaborated source the same way.
sources=(-D ION_ASAP7_MACROS -f "$file_list")
parameters=()
for word in ${EQUIV_PARAMETERS:-}; do
  parameters+=(-G "$word")
done
if [ ${#parameters[@]} -gt 0 ]; then
  echo "equiv: parameters $EQUIV_PARAMETERS"
fi
elab_top=${EQUIV_ELAB_TOP:-}
if [ -n "${EQUIV_BOXES:-}" ] && [ -z "$elab_top" ]; then
  elab_top=$top
fi
if [ -n "$elab_top" ]; then
  echo "equiv: elaborating $elab_top with its modules apart"
  $SYNTHESIS elab --top "$elab_top" --keep-hier "${libs[@]}" "${parameters[@]}" -D ION_ASAP7_MACROS -f "$file_list" \
    -o "$work/in/elab.sv" > "$work/elab.log" 2>&1 || {
    echo "equiv: $elab_top was not elaborated, see $work/elab.log" >&2
    tail -n 20 "$work/elab.log" >&2
    exit 4
  }
  sources=("$work/in/elab.sv")
  parameters=()
fi

# Write the reference
echo "equiv: writing the reference of $top"
$SYNTHESIS ref --top "$top" "${libs[@]}" "${boxes[@]}" "${parameters[@]}" "${sources[@]}" -o "$work/in/ref.v" \
  --findings "$work/in/findings.txt" > "$work/ref.log" 2>&1 || {
  echo "equiv: the reference of $top was not written, see $work/ref.log" >&2
  tail -n 20 "$work/ref.log" >&2
  exit 4
}

# Read the findings
# An x, an undriven net or a case pragma of the source lets the netlist take
# any value there, so the job then treats x of the reference as free to
# match; any other finding that can stop the check fails it here.
golden_x=free
if grep -Eq '^(x|undriven|full_case|parallel_case)\b' "$work/in/findings.txt"; then
  golden_x=dont_care
  echo "equiv: the source leaves values open (see in/findings.txt), golden_x dont_care"
fi
if grep -Eq '^(stop|latch|z)\b' "$work/in/findings.txt"; then
  echo "equiv: findings that the check does not cover:" >&2
  grep -E '^(stop|latch|z)\b' "$work/in/findings.txt" >&2
  exit 4
fi

# Write the job
# The memory budget keeps the check of the whole block inside a share of a
# machine that other jobs use too; a check that reaches it has no answer and
# fails.
lib_list=$(printf "'in/%s', " $(cd "$work/in" && ls *.lib))
cat > "$work/job.yaml" <<EOF
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: $golden_x
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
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
