#!/usr/bin/env bash
# Synthesizes the reduced switch with gatesyn and runs top-level tests on the netlist in Poppy,
# from X, with the ASAP7 cell models and no timing
#   tools/netlist_sim.sh [BUILD_DIR]
set -uo pipefail

build=${1:-build/netlist}
tests=${NETLIST_TESTS:-smoke uc_random reset_traffic}
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
mkdir -p "$build"

TMPDIR=/tmp gatesyn tools/synth.tcl gd_switch syn/gd_switch_small_macros.f syn/gd_switch.sdc \
  "$build/synth" 4 >"$build/synth.log" 2>&1 || { echo "netlist-sim: synthesis failed, see $build/synth.log"; exit 1; }
grep -h 'FLOW-040' "$build/synth.log"

# The shell in dv/netlist takes the RTL's name, so the netlist's own module is renamed
sed 's/^module gd_switch(/module gd_switch_netlist(/' "$build/synth/netlist.v" >"$build/gd_switch_netlist.v"
grep -q '^module gd_switch_netlist(' "$build/gd_switch_netlist.v" || { echo "netlist-sim: no gd_switch in the netlist"; exit 1; }

{
  grep -h '^+define+' rtl/gd_switch_small.f
  ls "$cells"/asap7sc7p5t_*_RVT_TT_*.v
  echo "$cells/empty.v"
  echo "$build/gd_switch_netlist.v"
  echo "-f dv/netlist/tb_netlist.f"
} >"$build/sim.f"

failed=0
for test in $tests; do
  log="$build/$test.log"
  start=$SECONDS
  poppy sim -f "$build/sim.f" --top tb_top --seed 1 -nospecify "+TEST=$test" >"$log" 2>&1
  rc=$?
  verdict=FAIL
  if [[ $rc -eq 0 ]] && grep -q "TEST $test: PASSED" "$log" &&
    grep -qE '^known check: [0-9]+ cycles from reset, 0 with an unknown control output' "$log" &&
    ! grep -qE 'FAILED|Error|error:' "$log"; then
    verdict=PASS
  fi
  [[ $verdict == PASS ]] || failed=1
  printf '%-6s %-16s %4ds  %s\n' "$verdict" "$test" $((SECONDS - start)) \
    "$(grep -h '^known check:' "$log" || echo 'no known check line')"
done
exit $failed
