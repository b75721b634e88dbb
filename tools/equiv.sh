#!/usr/bin/env bash
# Proves a routed netlist equal to the RTL of its module with eqcheck
#   tools/equiv.sh TOP FILE_LIST NETLIST SYNTH_DIR WORK_DIR [THREADS]
set -euo pipefail

top=$1
file_list=$2
netlist=$3
synth_dir=$4
work=$5
threads=${6:-2}
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM

libs=()
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  libs+=("$lib_dir/asap7sc7p5t_$group")
done
libs+=("$lib_dir"/fakeram7_*.lib "$lib_dir"/fakeregfile_*.lib)

# The proof is two jobs whose claims chain. The RTL is proved against the synthesized netlist,
# guided by the synthesis stages, which follow every register that synthesis merged or dropped.
# The synthesized netlist is then proved against the routed one register by register. Timing
# repair in layout rebuilds cones of logic that the stages do not know, and one job from the RTL
# straight to the routed netlist ran out of its budget on the large units.
# eqcheck refuses inputs in its working folder and paths through links, so the inputs go one
# folder below a real path.
work=$(realpath -m "$work")
rm -rf "$work"
mkdir -p "$work/rtl/in" "$work/layout/in"
cp "$synth_dir/netlist.v" "$work/rtl/in/net.v"
cp -r "$synth_dir/stages" "$work/rtl/in/st"
cp "$synth_dir/netlist.v" "$work/layout/in/synth.v"
cp "$netlist" "$work/layout/in/net.v"

lib_args=()
lib_list=""
for lib in "${libs[@]}"; do
  lib_args+=(--lib "$lib")
  lib_list+="'$lib', "
done
gatesyn ref --top "$top" "${lib_args[@]}" -o "$work/rtl/in/ref.v" \
  --findings "$work/rtl/in/findings.txt" -f "$file_list"

# The allocator's job took 17 minutes on two threads of a busy machine, so the budget leaves
# about half of it spare.
common="verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [${lib_list%, }]
clock: ['clk_i']
threads: $threads
budget_wall_s: 1800
report_json: 'report.json'
log_file: 'eqcheck.log'"

cat >"$work/rtl/job.yaml" <<EOJ
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
$common
mode: replace
golden_x: free
coarse_cells: true
hints: ['in/st']
EOJ

cat >"$work/layout/job.yaml" <<EOJ
input_paths: ['in/synth.v', 'in/net.v']
$common
registers: paired
EOJ

cd "$work/rtl"
eqcheck --config job.yaml
cd "$work/layout"
eqcheck --config job.yaml
