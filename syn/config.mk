# Layout of the reduced switch, or of one unit (GD_TOP), from the synthesized netlist

GD_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
GD_TOP ?= gd_switch

export DESIGN_NAME = $(GD_TOP)
export DESIGN_NICKNAME = $(GD_TOP)

# The netlist comes from our own synthesis run, so the flow's synthesis step only copies it
export SYNTH_NETLIST_FILES = $(GD_NETLIST)
export SDC_FILE = $(GD_SYN_DIR)/gd_switch.sdc

# SRAM and register file macros
GD_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32 fakeram7_128x64 \
            fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(GD_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(GD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners, the macros' single view in both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export PLACE_DENSITY = 0.55

# Units sized by their pins
# The crossbar has about 34,000 pins, the register file 19,500 (dep_mask_o alone is 16,384),
# reconf 17,700 (the reconfiguration state goes out once to every unit that reads it), drop
# 15,100 (head_i and next_i are 7,124 bits each) and the queue unit 13,800.
# Pins go one track apart (48 nm on M4 and M5), and
# the die edge is chosen so that half to two thirds of the edge tracks carry a pin. Sized by
# area, these dies would have fewer pin slots than pins.
# The crossbar also puts pins on M6 and M7, so that its die shrinks to 440 um.
GD_PIN_EDGE_gd_xbar := 440
GD_PIN_EDGE_gd_csr := 420
GD_PIN_EDGE_gd_reconf := 400
GD_PIN_EDGE_gd_voq := 360
GD_PIN_EDGE_gd_drop := 310
GD_PIN_EDGE := $(GD_PIN_EDGE_$(GD_TOP))
GD_CORE_EDGE = $(shell echo $$(($(GD_PIN_EDGE) - 5)))

# Pins on M4 to M7
# The allocator is sized by area at 28% rather than 25%, to shorten the wires from its pins to
# the logic, because its worst paths start at inputs. Its 15,935 pins would fill 75% of the slots
# that M4 and M5 give on that die, so its pins also go on M6 and M7, one track apart, and the four
# layers are filled to 43%.
ifneq ($(filter $(GD_TOP),gd_xbar gd_alloc),)
  export IO_PLACER_H = M4 M6
  export IO_PLACER_V = M5 M7
endif
ifeq ($(GD_TOP),gd_alloc)
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

ifneq ($(GD_PIN_EDGE),)
  export DIE_AREA = 0 0 $(GD_PIN_EDGE) $(GD_PIN_EDGE)
  export CORE_AREA = 5 5 $(GD_CORE_EDGE) $(GD_CORE_EDGE)
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
  ifeq ($(GD_TOP),gd_voq)
    export MACRO_PLACEMENT_TCL = $(GD_SYN_DIR)/gd_voq_macros.tcl
  endif
else ifeq ($(GD_TOP),gd_ibuf)
  export CORE_UTILIZATION = 20
  export CORE_ASPECT_RATIO = 1
  export MACRO_PLACEMENT_TCL = $(GD_SYN_DIR)/gd_ibuf_macros.tcl
else ifeq ($(GD_TOP),gd_alloc)
  export CORE_UTILIZATION = 28
  export CORE_ASPECT_RATIO = 1
  # Pin band
  # The core stands 5 um inside the die, as in the units sized by their pins, and not the flow's
  # 1 um. With 1 um the router left a short between two top-layer pins at the die edge (M6 at 30%,
  # M7 at 28%), once after running a pin's wire 31 um along the edge inside that strip. The band
  # holds no rows, rails or straps, so the wires of about 16 pins per um of edge fan out there.
  export CORE_MARGIN = 5
else
  export CORE_UTILIZATION = 25
  export CORE_ASPECT_RATIO = 1
endif

# The SRAM and register file macros have all their pins on M4 along one edge, where the router
# left violations with a 2 um halo. The buffer and queue units get wider channels and keep the
# rows further back from that edge. The macros of the buffer and queue units are placed by hand
# (see their placement files), because the router left violations at pin edges where the macro
# placer had put them.
ifneq ($(filter $(GD_TOP),gd_ibuf gd_voq),)
  export MACRO_PLACE_HALO = 10 10
  export MACRO_ROWS_HALO_X = 6
  export MACRO_ROWS_HALO_Y = 6
endif

# Timing repair after the clock tree
# The flow's repair after the tree is skipped, and syn/cts.tcl repairs instead, once it has
# timed the ports between units from our own tree.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(GD_SYN_DIR)/cts.tcl

# Hold margin
# Every input between units can change 50 ps before the unit's earliest flip-flop is clocked, so
# the flip-flops deep in the tree need hold buffers on their inputs, and detailed routing then
# took up to 11 ps from what repair left at BC. Every unit therefore repairs hold to a margin of
# 20 ps, with a second pass without the flow's cap on buffers. tx and ibuf take 40 ps, because
# routing took more than 20 ps there (26 ps in ibuf, at the skid registers behind wr_i, whose
# clock pins are among the earliest of its tree).
export HOLD_SLACK_MARGIN = $(if $(filter gd_tx gd_ibuf,$(GD_TOP)),40,20)

# Worst setup and hold path at each corner, read by the layout check
export POST_FINAL_REPORT_TCL = $(GD_SYN_DIR)/signoff.tcl
