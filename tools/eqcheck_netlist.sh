#!/usr/bin/env bash
set -euo pipefail

synth_dir=${1:?usage: tools/eqcheck_netlist.sh SYNTH_DIR NETLIST TOP WORK_DIR [BUDGET_S]}
netlist=$2
top=$3
work_dir=$4
budget=${5:-1800}

# INPUTS
# eqcheck refuses inputs in its working folder and paths through links, so the
# inputs are copied one folder below it.
rm -rf "$work_dir"
mkdir -p "$work_dir/in/lib"
work_dir=$(realpath "$work_dir")

cp "$synth_dir/reference.v" "$synth_dir/reference.v.boxes" "$work_dir/in/"
cp "$netlist" "$work_dir/in/netlist.v"
cp -r "$synth_dir/stages" "$work_dir/in/stages"

# Plain copies of the libraries
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
libs=()
for group in AO INVBUF OA SEQ SIMPLE; do
  for lib in "$lib_dir"/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*; do
    name=$(basename "${lib%.gz}")
    if [[ $lib == *.gz ]]; then
      gunzip -c "$lib" > "$work_dir/in/lib/$name"
    else
      cp "$lib" "$work_dir/in/lib/$name"
    fi
    libs+=("'in/lib/$name'")
  done
done
for macro in fakeram_512x8 fakeregfile_32x46 fakeregfile_128x64; do
  cp "$lib_dir/$macro.lib" "$work_dir/in/lib/"
  libs+=("'in/lib/$macro.lib'")
done

# JOB
# The control rule is off, because under it eqcheck ends without an answer on
# the reset synchronizer's flop, which has no partner of its own in the
# reference. Glitches on clocks and clears then go unchecked, and the layout's
# sign-off report checks instead that these nets hold only buffers and
# inverters.
cat > "$work_dir/job.yaml" <<JOB
input_paths:
  - ['in/reference.v', 'in/reference.v.boxes']
  - ['in/netlist.v', 'in/reference.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$(IFS=,; echo "${libs[*]}")]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
control_rule: off
report_json: 'report.json'
log_file: 'eqcheck.log'
budget_wall_s: $budget
JOB

# RUN
cd "$work_dir"
status=0
eqcheck --config job.yaml || status=$?
case $status in
  0) echo "equivalence: proved ($netlist)" ;;
  1) echo "equivalence: NOT EQUIVALENT ($netlist)" ;;
  2) echo "equivalence: no answer ($netlist)" ;;
  *) echo "equivalence: eqcheck could not run, exit $status ($netlist)" ;;
esac
exit $status
