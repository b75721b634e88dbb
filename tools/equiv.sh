#!/usr/bin/env bash
# Proves a routed netlist equal to the RTL of its module with eqcheck
#   tools/equiv.sh TOP FILE_LIST NETLIST STAGES_DIR WORK_DIR
set -euo pipefail

top=$1
file_list=$2
netlist=$3
stages=$4
work=$5
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$lib_dir/asap7sc7p5t_$group")
done
libs+=("$lib_dir"/fakeram7_*.lib "$lib_dir"/fakeregfile_*.lib)

# eqcheck refuses inputs in its working folder and paths through links, so the inputs go one
# folder below a real path.
work=$(realpath -m "$work")
rm -rf "$work"
mkdir -p "$work/in"
cp "$netlist" "$work/in/net.v"
cp -r "$stages" "$work/in/st"

lib_args=()
lib_list=""
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
  lib_list+="'$lib', "
done
gatesyn ref --top "$top" "${lib_args[@]}" -o "$work/in/ref.v" --findings "$work/in/findings.txt" \
  -f "$file_list"

cat >"$work/job.yaml" <<EOJ
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk_i']
hints: ['in/st']
budget_wall_s: 1800
report_json: 'report.json'
log_file: 'eqcheck.log'
EOJ

cd "$work"
eqcheck --config job.yaml
