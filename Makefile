# Gaida-SW: lint, structural check, tests and model checks

SHELL := bash
BUILD ?= build
SEED ?= 1
JOBS ?= $(shell nproc)

include tools/tools.mk

.DEFAULT_GOAL := all

BUILDS := full net small
FLIST_full := rtl/gd_switch.f
FLIST_net := rtl/gd_switch_net.f
FLIST_small := rtl/gd_switch_small.f
RTL_SV := $(wildcard rtl/*.sv)

CI_TARGETS := lint elab test net coverage formal mutants
CI_TEST_JOBS ?= 5

.PHONY: all ci test-times coverage-times lint lint-verilator lint-slang lint-format lint-ports port-kinds elab alloc-ports test coverage formal mutants model net net8 synth pnr netlist-sim clean tool-versions

all: lint elab test

# Everything CI runs on a landing. The stages run in three lanes at once: the tests, the coverage,
# and the rest in a row (lint, elab, formal, mutants, net), which needs one to four cores. The
# three lint steps take the first three of the five slots side by side. Each stage prints its
# output whole when it ends, and a failed stage leaves the other lanes running. The network runs
# take 1.5 to 3.4 GB each, so they come last in their lane, after the large coverage builds.
ci:
	$(MAKE) --no-print-directory -j5 --keep-going --output-sync=target CI_LANES=1 \
	  JOBS=$(CI_TEST_JOBS) $(CI_TARGETS)

ifdef CI_LANES
elab: | lint
formal: | elab
mutants: | formal
net: | mutants
endif

lint: lint-verilator lint-slang lint-format lint-ports

# The SDC's table of port kinds must match the RTL; make port-kinds writes it again
lint-ports:
	python3 syn/gd_port_kinds.py --check syn/gd_ports.tcl

port-kinds:
	python3 syn/gd_port_kinds.py syn/gd_ports.tcl

lint-verilator:
	$(foreach b,$(BUILDS),verilator --lint-only -Wall --top-module gd_switch lint/verilator.vlt -f $(FLIST_$(b)) &&) true

lint-slang:
	$(foreach b,$(BUILDS),slang --quiet -Weverything --top gd_switch -f $(FLIST_$(b)) &&) true

lint-format:
	@for f in $(RTL_SV); do \
	  verible-verilog-format --flagfile=.verible.format --verify $$f || { echo "format: $$f"; exit 1; }; \
	done

elab:
	@mkdir -p $(BUILD)/elab
	$(ELAB) --top gd_switch -f $(FLIST_full)

# Port bits of gd_alloc at full size, against the 16,000-bit limit of its layout
ALLOC_SV := rtl/gd_pkg.sv rtl/gd_alloc_pkg.sv rtl/gd_alloc_rr.sv rtl/gd_alloc_vlarb.sv \
	rtl/gd_alloc_round.sv rtl/gd_alloc_match.sv rtl/gd_alloc_hold.sv rtl/gd_alloc_mcres.sv \
	rtl/gd_alloc_ucres.sv rtl/gd_alloc.sv

alloc-ports:
	@mkdir -p $(BUILD)
	yosys -q -p "read_slang -D SYNTHESIS -I rtl $(ALLOC_SV) --top gd_alloc; \
	  tee -q -o $(BUILD)/alloc_ports.txt portlist gd_alloc"
	@awk '/^(input|output) \[[0-9]+:0\] / { split($$2, r, ":"); total += substr(r[1], 2) + 1; next } \
	  /^module gd_alloc$$/ { next } { print "unparsed: " $$0; bad = 1 } \
	  END { print "gd_alloc port bits:", total; exit (bad || total == 0 || total > 16000) }' \
	  $(BUILD)/alloc_ports.txt

test:
	@mkdir -p $(BUILD)/test
	python3 dv/unit/csr/check_regs.py
	SIM="$(SIM)" SIM_CACHE="$(SIM_CACHE)" BUILD="$(BUILD)/test" JOBS="$(JOBS)" \
	  bash dv/run_tests.sh dv/tests/list.txt

# Seconds per test from the last test and net runs, which the runner takes for its order
test-times:
	@{ echo "# Seconds per test from the results of make test and make net, longest first;" \
	  "make test-times writes this file again from the last runs"; \
	  cat $(or $(wildcard $(BUILD)/test/results.txt $(BUILD)/net/results.txt $(BUILD)/net8/results.txt),$(error no test results in $(BUILD))) | \
	  awk '{ print $$2, $$3 + 0 }' | sort -k2,2nr -k1,1 -s; } > dv/tests/times.txt

# Line, branch and cover point coverage in Verilator. The full-size top-level builds are left
# out, and so are the full-size allocator and request-stage testbenches and the network build
# with RAM macros (builds of 2,287, 1,227 and 1,420 s in the last full run, the first on the
# lane's longest path). The runs of commit 600091e reached every line, branch and cover point
# without them that they reached with them. Their tests still run in make test.
COV_SKIP := dv/tb/tb_full.f dv/tb/tb_full_macros.f dv/unit/alloc/tb_alloc.f \
	dv/unit/voq/tb_voq_req.f dv/tb/tb_net_macros.f

coverage:
	@mkdir -p $(BUILD)/coverage
	python3 dv/coverage/run_coverage.py --build $(BUILD)/coverage --jobs 4 \
	  $(addprefix --skip-flist ,$(COV_SKIP))

coverage-times:
	@{ echo "# Seconds per coverage build and run, as run_coverage.py writes them to times.txt in" \
	  "its build folder; make coverage-times copies the last run here"; \
	  cat $(BUILD)/coverage/times.txt; } > dv/coverage/times.txt

# SymbiYosys proofs at small sizes; anything but a pass fails the target. Under make ci the
# proofs share the machine with the tests and the coverage runs, and the free-list proof, 202 s
# on its own in the last full run, took 705 s on one core of a loaded machine, so each file gets
# 1200 s before it counts as failed.
FORMAL_SBY := $(wildcard formal/*.sby)

formal:
	@mkdir -p $(BUILD)/formal
	@for f in $(FORMAL_SBY); do \
	  n=$$(basename $$f .sby); \
	  start=$$SECONDS; \
	  ( cd formal && timeout 1200 sby -f -j 2 --prefix $(abspath $(BUILD))/formal/$$n $$n.sby ) \
	    > $(BUILD)/formal/$$n.log 2>&1 \
	    || { grep -E 'DONE|failed assertion' $(BUILD)/formal/$$n.log; echo "formal: $$n FAILED"; exit 1; }; \
	  grep -h 'DONE' $(BUILD)/formal/$$n.log; \
	  echo "formal: $$n passed in $$((SECONDS - start)) s"; \
	done

# Planted one-line faults, each run on its own copy of the tree
MUTANT_JOBS ?= 4

mutants:
	@mkdir -p $(BUILD)/mutants
	SIM="$(SIM)" SIM_CHECK="$(SIM_CHECK)" BUILD="$(BUILD)/mutants" JOBS=$(MUTANT_JOBS) bash dv/mutants/run.sh

# Network reconfiguration scenarios; the 8x8 mesh runs apart because of its run time
net:
	python3 dv/net/routes.py --check
	@mkdir -p $(BUILD)/net
	SIM="$(SIM)" SIM_CACHE="$(SIM_CACHE)" BUILD="$(BUILD)/net" JOBS=2 bash dv/run_tests.sh dv/net/list.txt

net8:
	python3 dv/net/routes.py --check
	@mkdir -p $(BUILD)/net8
	SIM="$(SIM)" SIM_CACHE="$(SIM_CACHE)" BUILD="$(BUILD)/net8" JOBS=2 bash dv/run_tests.sh dv/net/list_8x8.txt

# Full-size synthesis, unit by unit and then the top with the units as black boxes. The unit
# netlists are then linked under the top netlist and timed as one switch, and the check fails
# on that run's negative setup slack or on any report it cannot read. The request stage is also
# synthesized alone, so that the allocator's port bits and the cells of sixteen request stages
# and the allocator are checked against their budgets.
SYNTH_UNITS := gd_rx gd_route gd_drop gd_voq gd_ibuf gd_alloc gd_xbar gd_tx gd_reconf gd_csr
SYNTH_THREADS ?= 4
SYNTH_DIR := $(BUILD)/synth
SYNTH_SDC := syn/gd_switch.sdc syn/gd_switch_prelayout.sdc
SYNTH_INPUTS := $(RTL_SV) rtl/gd_assert.svh $(SYNTH_SDC) syn/gd_budgets.tcl syn/gd_ports.tcl syn/gd_switch_macros.f \
  $(SYNTH_SCRIPTS)
SYNTH_NETLISTS := $(SYNTH_DIR)/gd_switch_top/netlist.v \
  $(foreach u,$(SYNTH_UNITS),$(SYNTH_DIR)/$(u)/netlist.v)

synth: $(SYNTH_DIR)/switch/wns.rpt $(SYNTH_DIR)/gd_voq_req/netlist.v
	$(BUDGET_CHECK) --alloc $(SYNTH_DIR)/gd_alloc --stage $(SYNTH_DIR)/gd_voq_req --inputs 16 \
	  --port-budget 16000 --cell-budget 1300000
	$(TIMING_CHECK) $(addprefix $(SYNTH_DIR)/,switch $(SYNTH_UNITS) gd_switch_top)

$(SYNTH_DIR)/%/netlist.v: $(SYNTH_INPUTS)
	$(call SYNTH_RUN,$*,syn/gd_switch_macros.f,"$(SYNTH_SDC)",$(SYNTH_DIR)/$*,$(SYNTH_THREADS))

$(SYNTH_DIR)/gd_switch_top/netlist.v: $(SYNTH_INPUTS)
	$(call SYNTH_RUN,gd_switch,syn/gd_switch_macros.f,"$(SYNTH_SDC)",$(SYNTH_DIR)/gd_switch_top,$(SYNTH_THREADS),"$(SYNTH_UNITS)")

TIMING_SDC := syn/gd_switch.sdc syn/gd_switch_prelayout.sdc

$(SYNTH_DIR)/switch/wns.rpt: $(SYNTH_NETLISTS) $(TIMING_SDC) $(TIMING_SCRIPTS)
	$(call TIMING_RUN,gd_switch,"$(TIMING_SDC)",$(SYNTH_DIR)/switch,$(SYNTH_NETLISTS))

# Layout and equivalence of the routed netlists, unit by unit at full size, outside CI. The
# crossbar, register file, reconf, voq and drop get a die sized by their pins (syn/config.mk).
# A sub-make runs PNR_JOBS units side by side and goes on past a failed unit. Each unit's layout
# and proof leave their exit codes in its folder, and the check then reads every unit, so its
# verdict is the target's. A layout with two threads (PNR_CORES) took up to 5.8 GB and used
# little more than one core on average, and a proof took up to 3.8 GB, so three units at a time
# fit in 24 GB and 8 cores. The units start longest first, the allocator first because its proof
# can take the whole of its budget.
PNR_UNITS := gd_alloc gd_xbar gd_voq gd_csr gd_ibuf gd_drop gd_tx gd_reconf gd_rx gd_route
PNR_JOBS ?= 3
PNR_DIR := $(BUILD)/pnr

pnr: $(foreach u,$(PNR_UNITS),$(SYNTH_DIR)/$(u)/netlist.v)
	-@$(MAKE) --no-print-directory -j$(PNR_JOBS) --keep-going $(addprefix pnr-,$(PNR_UNITS))
	$(PNR_CHECK) $(PNR_DIR) $(PNR_UNITS)

# One unit: its layout, then the proof of its routed netlist if the layout finished
pnr-%: $(SYNTH_DIR)/%/netlist.v
	@rm -rf $(PNR_DIR)/$*
	@mkdir -p $(PNR_DIR)/$*
	@echo "pnr: $* layout started"
	@start=$$SECONDS; \
	  $(call PNR_RUN,$(abspath $(PNR_DIR)/$*),$(abspath $<),$*) > $(PNR_DIR)/$*/layout.log 2>&1; \
	  status=$$?; \
	  echo $$status > $(PNR_DIR)/$*/layout.exit; \
	  echo "pnr: $* layout exit $$status in $$((SECONDS - start)) s"; \
	  test $$status = 0
	@start=$$SECONDS; \
	  $(call EQUIV_RUN,$*,syn/gd_switch_macros.f,$(PNR_DIR)/$*/results/asap7/$*/base/6_final.v,$(SYNTH_DIR)/$*,$(PNR_DIR)/$*/equiv) \
	    > $(PNR_DIR)/$*/equiv.log 2>&1; \
	  status=$$?; \
	  echo $$status > $(PNR_DIR)/$*/equiv.exit; \
	  echo "pnr: $* equivalence exit $$status in $$((SECONDS - start)) s"; \
	  test $$status = 0

# Top-level tests on the synthesized netlist of the reduced switch, started from X, outside CI
netlist-sim:
	$(call NETLIST_SIM,$(BUILD)/netlist)

# Murphi models of the token protocol, outside CI. A run names its model and any constants it
# sets, so the four-switch ring runs from the same file as the triangle.
MODEL_RUNS := gd_token gd_token:NPKT=1:FAIL=0:STALE=0 gd_token:TOPO=4 gd_token:NVL=1:NPKT=1 \
  gd_token:TOPO=4:NVL=1:NPKT=1 gd_token:NVL=1:NPKT=1:LATENCY=1 gd_reconf_pipe gd_reconf_pipe:SPLIT=0

model:
	@mkdir -p $(BUILD)/model
	@for r in $(MODEL_RUNS); do \
	  m=$${r%%:*}; n=$$(echo $$r | tr ':=' '__'); \
	  cp dv/model/$$m.m $(BUILD)/model/$$n.m; \
	  for kv in $$(echo $$r | cut -s -d: -f2- | tr ':' ' '); do \
	    sed -i "s/^\(  $${kv%%=*}: \)[0-9]*;/\1$${kv#*=};/" $(BUILD)/model/$$n.m; \
	    grep -q "^  $${kv%%=*}: $${kv#*=};" $(BUILD)/model/$$n.m || { echo "model: cannot set $$kv"; exit 1; }; \
	  done; \
	  echo "model: $$n"; \
	  rumur --threads 2 --output $(BUILD)/model/$$n.c $(BUILD)/model/$$n.m || exit 1; \
	  cc -O2 -mcx16 -o $(BUILD)/model/$$n $(BUILD)/model/$$n.c -lpthread || exit 1; \
	  start=$$SECONDS; \
	  timeout 300 $(BUILD)/model/$$n > $(BUILD)/model/$$n.log 2>&1 \
	    || { tail -n 30 $(BUILD)/model/$$n.log; echo "model: $$n FAILED"; exit 1; }; \
	  grep -E '^\s+[0-9]+ states,' $(BUILD)/model/$$n.log; \
	  echo "model: $$n passed in $$((SECONDS - start)) s"; \
	done

clean:
	rm -rf $(BUILD)
