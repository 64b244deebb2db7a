# One unit of Kingsnake-LDPC on ASAP7

FLOW_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM        = asap7
export DESIGN_NAME     = $(KS_TOP)
export DESIGN_NICKNAME = $(KS_UNIT)

# Sources, parameters and black boxes come from the unit table through run.sh
export SYNTH_HDL_FRONTEND   = slang
export VERILOG_FILES        = $(KS_SOURCES)
export VERILOG_INCLUDE_DIRS = $(KS_REPO)/rtl/lib
export VERILOG_DEFINES      = -D KS_ASAP7_MACROS
export VERILOG_TOP_PARAMS   = $(KS_PARAMS)
export SYNTH_BLACKBOXES     = $(KS_BLACKBOXES)
export SYNTH_HIERARCHICAL   = $(if $(KS_HIER),1,0)
export SDC_FILE             = $(FLOW_DIR)/constraint.sdc

# Port delays as fractions of the clock period, read by constraint.sdc
include $(FLOW_DIR)/../ports.mk

# Skip the generic ABC pass in synth; the flow maps with its own ABC script
export SYNTH_ARGS = -noabc

# Every macro that the RAM wrappers can pick
KS_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_128x64 \
            fakeram7_256x32 fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 \
            fakeram7_64x28 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(KS_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(KS_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# The macros ship one Liberty file each, so they are timed with the same data
# at both corners.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Leave full adders to ABC rather than fixed FAx1 and HAxp5 cells, which it
# cannot restructure for speed
export ADDER_MAP_FILE =

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

export NUM_CORES ?= 2
