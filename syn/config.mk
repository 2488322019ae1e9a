# Layout of Broadway-CS in ASAP7

# One run lays out one top (the block or a unit alone) from its synthesized
# netlist. The Makefile's pnr targets give the top, the run's name and the
# netlist.
export PLATFORM = asap7
export DESIGN_NAME ?= bw_top
export DESIGN_NICKNAME = broadway
export FLOW_VARIANT ?= $(DESIGN_NAME)

# Project root, from this file
BW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Sources from the file lists, for a run that synthesizes in the flow. The
# flow expands every variable when it lists them, so bw_list checks that it
# was given a file.
bw_list = $(if $(1),$(foreach word,$(shell sed 's|//.*||' $(BW_ROOT)/$(1)),\
	$(if $(filter +incdir+%,$(word)),,\
	$(if $(filter -f,$(word)),,\
	$(if $(filter rtl/%.f,$(word)),$(call bw_list,$(word)),$(BW_ROOT)/$(word))))))

export VERILOG_FILES = $(call bw_list,rtl/bw_top.f)
export VERILOG_INCLUDE_DIRS = $(BW_ROOT)/rtl/include
export SDC_FILE = $(BW_ROOT)/syn/bw_top.sdc

# RAM macros
BW_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32
export ADDITIONAL_LEFS = $(foreach macro,$(BW_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(BW_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners, the slow one for optimization
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55

# Hold repair of the reduced build and the full forward transform aims 12 ps
# above zero at every corner. With the flow's margin of zero, detailed routing
# took back up to 10.8 ps of hold slack at BC on 83 endpoints of the reduced
# build and left the transform 2.9 ps short at a RAM macro's write data pin.
# A margin of 20 ps added 43,348 hold buffers to the reduced build that global
# routing could not fit. With 12 ps the transform's detailed routing stops
# with about 1,800 violations over its delay-line RAM macros, so neither
# margin closes that layout yet.
ifneq ($(filter reduced fft,$(FLOW_VARIANT)),)
export HOLD_SLACK_MARGIN = 12
endif
