# OpenROAD flow configuration for Szolnok-BF on ASAP7

export PLATFORM = asap7
export DESIGN_NICKNAME = szolnok_bf
export DESIGN_NAME ?= szb_top_reduced

SZB_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SZB_LISTS := $(shell sed -n 's/^-f //p' $(SZB_ROOT)/rtl/top/top.f)
SZB_FILES := $(foreach f,$(SZB_LISTS),$(shell grep -v '^-f' $(SZB_ROOT)/$(f))) \
  $(shell grep -v '^-f' $(SZB_ROOT)/rtl/top/top.f)

export VERILOG_FILES = $(addprefix $(SZB_ROOT)/,$(SZB_FILES))
export VERILOG_DEFINES = -DSYNTHESIS -DSZB_ASAP7_MACROS
export SDC_FILE = $(SZB_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export SYNTH_HIERARCHICAL = 1

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

SZB_MACROS = fakeram_512x8 fakeram7_2048x39 fakeregfile_128x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(SZB_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(SZB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export MACRO_PLACE_HALO = 2 2

# Every RAM over 4,096 bits is a macro behind the RAM wrappers, and so is a
# smaller one that asks for it. The arrays left above that size are the
# constant coefficient and sine tables of the interpolators and the NCO,
# which map to logic with no storage, so the check is raised to let them
# through.
export SYNTH_MEMORY_MAX_BITS = 32768
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60

# A unit input may change 50 ps after the clock edge at the unit's clock
# pin, while the clock reaches the input registers 100 to 300 ps after that
# pin, so every input register needs hold buffers. In a small unit these
# pass the flow's limit of 20 % of the instances, at which its repair after
# the clock tree stops with an error. Each unit repairs setup and hold
# after its clock tree with a limit of as many buffers as instances.
# The hold budget itself is not split by clock latency, because one budget
# serves both corners while the latency at WC is about twice that at BC.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL = $(SZB_ROOT)/syn/cts_repair.tcl
export SZB_HOLD_BUFFER_PERCENT = 100

# Floorplans of their own for the units that hold macros
-include $(SZB_ROOT)/syn/unit_$(DESIGN_NAME).mk
