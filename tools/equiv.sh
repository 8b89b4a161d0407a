#!/bin/sh
# Proves a synthesized or routed netlist equal to the RTL of its top with eqcheck
# Arguments: top, file list, netlist, stages folder of its synthesis, work folder
set -eu
top=$1
file_list=$2
netlist=$3
stages=$4
work=$5

# eqcheck refuses inputs in its own folder and paths through links
rm -rf "$work"
mkdir -p "$work/in"
work=$(cd "$work" && pwd -P)

lib_options=""
for lib in $SYNTH_LIBS $SYNTH_MACRO_LIBS; do
  lib_options="$lib_options --lib $lib"
done
box_options=""
for macro in $SYNTH_MACROS; do
  box_options="$box_options --blackbox $macro"
done

# shellcheck disable=SC2086
gatesyn ref --top "$top" $lib_options $box_options --findings "$work/in/ref.findings" \
  -o "$work/in/ref.v" -f "$file_list"
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/stages"

lib_list=""
for lib in $SYNTH_LIBS $SYNTH_MACRO_LIBS; do
  lib_list="$lib_list${lib_list:+, }'$lib'"
done

cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
hints: ['in/stages']
threads: $EQUIV_THREADS
budget_wall_s: 1800
report_json: 'report.json'
log_file: 'eqcheck.log'
JOB

cd "$work"
eqcheck --config job.yaml
