# Kingsnake-LDPC build and test targets

BUILD_DIR ?= build
BUILDS    := ent cli
# Units that are also built and synthesized alone from their own file lists
LINT_UNITS := health adapt soft_dec
JOBS      ?= 4
FORMAL_JOBS ?= 4
# Lay out the rows of syn/pnr/units.txt marked for layout, and count every row
PNR_UNITS ?= $(shell awk '!/^\#/ && NF && $$7 == "yes" { print $$1 }' syn/pnr/units.txt)
PNR_COUNT_UNITS ?= $(shell awk '!/^\#/ && NF { print $$1 }' syn/pnr/units.txt)

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
FORMAT_FLAGS   := --flagfile=.verible-format

export TMPDIR ?= /tmp
export FLOW_HOME ?= /opt/orfs/flow

.PHONY: all lint lint-format lint-units format elab test coverage formal mutants soft-speed accuracy synth \
	syn-soft-dec syn-hard-dec syn-hard-dec-blocks syn-ent syn-ent-link gate pnr pnr-report pnr-count clean

all: lint elab test

lint: lint-format $(addprefix lint-,$(BUILDS)) lint-units

# Fail on any RTL file that Verible would change
lint-format:
	@echo "== format check ($(VERIBLE_FORMAT) --verify)"
	@command -v $(VERIBLE_FORMAT) > /dev/null || { echo "required tool missing: $(VERIBLE_FORMAT)"; exit 1; }
	@files=$$(find rtl -name '*.sv' -o -name '*.svh' | sort); \
	[ -n "$$files" ] || { echo "no RTL files found"; exit 1; }; \
	bad=0; \
	for f in $$files; do \
	  $(VERIBLE_FORMAT) $(FORMAT_FLAGS) --verify $$f > /dev/null 2>&1 || { echo "not formatted: $$f"; bad=$$((bad + 1)); }; \
	done; \
	echo "$$(echo $$files | wc -w) RTL files checked, $$bad not formatted"; \
	[ $$bad -eq 0 ]

# Format every RTL file in place with the same flags
format:
	$(VERIBLE_FORMAT) $(FORMAT_FLAGS) --inplace $$(find rtl -name '*.sv' -o -name '*.svh' | sort)

lint-%:
	@echo "== lint ks_ldpc_$* (verilator -Wall)"
	$(VERILATOR) --lint-only -Wall -Irtl/lib -f rtl/ks_ldpc_$*.f --top-module ks_ldpc_$*
	@echo "== lint ks_ldpc_$* (slang)"
	$(SLANG) -q -Irtl/lib -f rtl/ks_ldpc_$*.f --top ks_ldpc_$*

# Lint each unit alone with its own file list, which also holds its waivers
lint-units:
	@bad=0; \
	for unit in $(LINT_UNITS); do \
	  echo "== lint ks_$$unit alone (verilator -Wall)"; \
	  $(VERILATOR) --lint-only -Wall -Irtl/lib -f rtl/$$unit/ks_$$unit.f --top-module ks_$$unit \
	    || { echo "lint of ks_$$unit failed"; bad=$$((bad + 1)); }; \
	done; \
	[ $$bad -eq 0 ]

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	syn/elab.sh $* $(BUILD_DIR)/elab

# Run every suite once, with coverage data left in each suite's cov folder
test:
	dv/run_all.sh $(BUILD_DIR)

# Merge and check the coverage data of the last make test
coverage:
	python3 dv/coverage/check.py check $(BUILD_DIR)

# Run every proof, at most FORMAL_JOBS at once
formal:
	FORMAL_JOBS=$(FORMAL_JOBS) dv/formal/run.sh $(BUILD_DIR)/formal

mutants:
	dv/mutants/run.sh $(BUILD_DIR)/mutants

# Measure soft decoder cycles per iteration on the Z = 256, 580-circulant
# profiles, in their generated entry orders
soft-speed:
	SOFT_BUILDS=ent dv/soft_dec/run.sh $(BUILD_DIR)/soft_speed speed speed_random speed_ascending \
		speed_adverse

# Compare the soft decoder's frame errors with the float model (about an hour on 8 cores)
accuracy:
	dv/accuracy/run.sh $(BUILD_DIR)/accuracy

# Synthesize every unit and the client build on ASAP7, then time the enterprise build whole
synth:
	syn/flow/run.sh $(BUILD_DIR)/synth

syn-soft-dec:
	syn/flow/run.sh $(BUILD_DIR)/synth soft_dec

syn-hard-dec-blocks:
	syn/flow/run.sh $(BUILD_DIR)/synth hard_dec_blocks

syn-hard-dec:
	syn/flow/run.sh $(BUILD_DIR)/synth hard_dec

# Time the enterprise build whole: the units it is linked from, then the linked run
syn-ent:
	KS_SYN_JOBS=$(or $(KS_SYN_JOBS),1) syn/flow/run.sh $(BUILD_DIR)/synth hard_dec soft_dec staging recovery \
		enterprise_bb enterprise

# Link and time again from the netlists already in the build folder
syn-ent-link:
	syn/flow/run.sh $(BUILD_DIR)/synth enterprise

# Any one unit of syn/flow/units.txt, for example make syn-recovery or make syn-enterprise-part
syn-%:
	syn/flow/run.sh $(BUILD_DIR)/synth $(subst -,_,$*)

# Synthesize the reduced build, check its reset from X in Icarus and run one
# top-level test on the netlist (about an hour, outside CI)
gate:
	dv/gate/run.sh $(BUILD_DIR)/gate

# Lay out each unit on ASAP7, one at a time, then tabulate (hours, outside CI)
pnr:
	syn/pnr/run.sh $(BUILD_DIR)/pnr $(PNR_UNITS)

pnr-report:
	python3 syn/pnr/report.py $(BUILD_DIR)/pnr $(PNR_UNITS)

# Cell count of each unit after the flow's synthesis step, without layout
pnr-count:
	syn/pnr/count.sh $(BUILD_DIR)/pnr-count $(PNR_COUNT_UNITS)

clean:
	rm -rf $(BUILD_DIR)
