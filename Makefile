# Kingsnake-LDPC build and test targets

BUILD_DIR ?= build
BUILDS    := ent cli
JOBS      ?= 4

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

export TMPDIR ?= /tmp

.PHONY: all lint elab test mutants syn-hard-dec clean

all: lint elab test

lint: $(addprefix lint-,$(BUILDS))

lint-%:
	@echo "== lint ks_ldpc_$* (verilator -Wall)"
	$(VERILATOR) --lint-only -Wall -Irtl/lib -f rtl/ks_ldpc_$*.f --top-module ks_ldpc_$*
	@echo "== lint ks_ldpc_$* (slang)"
	$(SLANG) -q -Irtl/lib -f rtl/ks_ldpc_$*.f --top ks_ldpc_$*

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	syn/elab.sh $* $(BUILD_DIR)/elab

test:
	dv/run_all.sh $(BUILD_DIR)

mutants:
	dv/mutants/run.sh $(BUILD_DIR)/mutants

# Synthesize the hard decoder alone for ASAP7 and time it at 425 MHz (about 30 minutes)
syn-hard-dec:
	syn/hard_dec/run.sh $(BUILD_DIR)/syn

clean:
	rm -rf $(BUILD_DIR)
