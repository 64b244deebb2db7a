# Hard decoder on ASAP7

HARD_DEC_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR     := $(abspath $(HARD_DEC_DIR)/../..)

export PLATFORM        = asap7
export DESIGN_NAME     = ks_hard_dec
export DESIGN_NICKNAME = hard_dec

# Sources
export SYNTH_HDL_FRONTEND   = slang
export VERILOG_FILES        = $(REPO_DIR)/rtl/ks_pkg.sv \
                              $(sort $(wildcard $(REPO_DIR)/rtl/lib/*.sv)) \
                              $(sort $(wildcard $(REPO_DIR)/rtl/hard_dec/*.sv))
export VERILOG_INCLUDE_DIRS = $(REPO_DIR)/rtl/lib
export VERILOG_DEFINES      = -D KS_ASAP7_MACROS
export VERILOG_TOP_PARAMS   = LANES 256
export SDC_FILE             = $(HARD_DEC_DIR)/constraint.sdc

# Register file macros behind ks_ram_1r1w
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

# The macro ships one Liberty file, so it is timed with the same data at both
# corners.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Leave full adders to ABC rather than fixed FAx1 and HAxp5 cells, which it
# cannot restructure for speed
export ADDER_MAP_FILE =

# Macros and layout
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

export NUM_CORES ?= 3
