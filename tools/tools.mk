# Commands of the simulator, synthesis, layout and equivalence tools, included by the Makefile

# Simulator: compile and run in one call, exit 1 on $error or a failed assertion
SIM := poppy sim
# Simulator, build only: exits 1 on a compile or elaboration error
SIM_CHECK := poppy sim --lint-only

SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module $(2)

# Design read and structural checks: no latch, loop, undriven or multiply driven net
ELAB := gatesyn lint --rules chip --no-latches

# Synthesis and equivalence
SYNTH := gatesyn
EQUIV := eqcheck

tool-versions:
	@poppy --version
	@gatesyn --version
	@eqcheck --version
	@laypnr -version

# Synthesis: top, file list, SDC, output folder, threads, modules kept as black boxes
SYNTH_RUN = gatesyn tools/synth.tcl $(1) $(2) $(3) $(4) $(5) $(6)
SYNTH_SCRIPTS := tools/synth.tcl tools/common.tcl

# Timing of netlists linked under a top: top, SDC, output folder, netlists
TIMING_RUN = gatesyn tools/timing.tcl $(1) $(2) $(3) $(4)
TIMING_SCRIPTS := tools/timing.tcl tools/common.tcl

# Reader of the timing reports: the switch-wide folder first, whose negative slack fails
TIMING_CHECK = python3 tools/check_timing.py
BUDGET_CHECK = python3 tools/check_budgets.py

# Layout: the stock OpenROAD flow on the router, in folder $(1), from netlist $(2) of module $(3)
PNR_CORES ?= 2
PNR_RUN = $(MAKE) -C $(1) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  GD_TOP=$(3) GD_NETLIST=$(2) OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(PNR_CORES)

# Equivalence of a routed netlist: top, file list, netlist, synthesis output folder, work folder
EQUIV_THREADS ?= $(PNR_CORES)
EQUIV_RUN = tools/equiv.sh $(1) $(2) $(3) $(4) $(5) $(EQUIV_THREADS)

# Layout check: fails on a routing, DRC or timing miss at either corner, or an unread report
PNR_CHECK = python3 tools/pnr_check.py

# Netlist simulation: the reduced switch synthesized, then top-level tests on the netlist from X
NETLIST_SIM = tools/netlist_sim.sh $(1)

# Simulator cache of compiled testbenches, given a folder, so that the tests of one testbench
# compile it once
SIM_CACHE := --cache
