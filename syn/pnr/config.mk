# Layout of one Kingsnake-LDPC unit on ASAP7

PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
KS_REPO := $(abspath $(PNR_DIR)/../..)
comma   := ,

ifeq ($(strip $(KS_UNIT)),)
$(error KS_UNIT must name a unit of $(PNR_DIR)/units.txt)
endif

# Look the unit up in the table
KS_ROW := $(shell awk -v unit=$(KS_UNIT) '$$1 == unit { print; exit }' $(PNR_DIR)/units.txt)
ifeq ($(words $(KS_ROW)),7)
else
$(error unit $(KS_UNIT) has no complete row in $(PNR_DIR)/units.txt)
endif
ifeq ($(filter yes no,$(word 7,$(KS_ROW))),)
$(error unit $(KS_UNIT) has layout '$(word 7,$(KS_ROW))' in $(PNR_DIR)/units.txt, not yes or no)
endif

KS_TOP         := $(word 2,$(KS_ROW))
KS_SOURCE_SPEC := $(subst $(comma), ,$(word 3,$(KS_ROW)))
KS_PARAM_SPEC  := $(word 4,$(KS_ROW))
KS_UTILIZATION := $(word 5,$(KS_ROW))
KS_DENSITY     := $(word 6,$(KS_ROW))

# Expand globs and file lists, package and library first
KS_SOURCES := $(KS_REPO)/rtl/ks_pkg.sv $(sort $(wildcard $(KS_REPO)/rtl/lib/*.sv))
KS_SOURCES += $(foreach spec,$(KS_SOURCE_SPEC),$(if $(filter %.f,$(spec)),\
  $(addprefix $(KS_REPO)/,$(shell sed -e '/^[+#]/d' -e '/^\/\//d' -e '/\.vlt$$/d' $(KS_REPO)/$(spec))),\
  $(sort $(wildcard $(KS_REPO)/$(spec)))))
KS_SOURCES := $(shell printf '%s\n' $(KS_SOURCES) | awk '!seen[$$0]++')

export PLATFORM        = asap7
export DESIGN_NAME     = $(KS_TOP)
export DESIGN_NICKNAME = $(KS_UNIT)

export SYNTH_HDL_FRONTEND   = slang
export VERILOG_FILES        = $(KS_SOURCES)
export VERILOG_INCLUDE_DIRS = $(KS_REPO)/rtl/lib
export VERILOG_DEFINES      = -D KS_ASAP7_MACROS
export VERILOG_TOP_PARAMS   = $(if $(filter -,$(KS_PARAM_SPEC)),,$(subst =, ,$(subst $(comma), ,$(KS_PARAM_SPEC))))
export SDC_FILE             = $(PNR_DIR)/constraint.sdc

# Port delays as fractions of the clock period. constraint.sdc reads them, and
# clock_insertion.tcl reads them again after clock tree synthesis, because the
# SDC that the flow passes between steps keeps only the delays it computed.
include $(PNR_DIR)/../ports.mk

# Cluster each macro's clock pins on a leaf buffer of their own. With the
# default clusters of four macros some macro clock pins hung on a 250 um wire
# from an upper buffer, late by up to 300 ps against the flip-flops. CTS_ARGS
# replaces the flow's own arguments, so those are given again.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets \
                  -macro_clustering_size 2 -macro_clustering_max_diameter 10

# Set the port clock latency after clock tree synthesis, then repair timing
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL           = $(PNR_DIR)/clock_insertion.tcl
export SYNTH_ARGS           = -noabc

# Macros that the RAM wrappers can pick
KS_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_128x64 \
            fakeram7_256x32 fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 \
            fakeram7_64x28 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(KS_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(KS_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# The macros have one Liberty file each, so both corners time them with the
# same data.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Leave adders to ABC, which can restructure them for speed
export ADDER_MAP_FILE =

# Floorplan and placement
export CORE_UTILIZATION  = $(KS_UTILIZATION)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = $(KS_DENSITY)

# Space the profile's and the tracker's macros 12 um apart so that cell rows
# run between them. With 4 um gaps the profile's 15 list RAM macros left no
# row between them, and the cells of the list read moved up to 169 um when the
# placement was legalized. The tracker's tie cells of its macro inputs found
# no legal site in those gaps once the erase walk was added. The health
# table's 32 macros with 4 um gaps left about 11,000 routing violations after
# the first detailed route, and the router ran out of memory.
ifeq ($(filter $(KS_UNIT),profile tracker health),$(KS_UNIT))
export MACRO_PLACE_HALO  = 6 2
else
export MACRO_PLACE_HALO  = 2 2
endif

export NUM_CORES ?= 3
