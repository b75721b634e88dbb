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
# Units with 1024-bit flit ports need the die perimeter for their pins rather than area
export CORE_UTILIZATION = 25
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.55
