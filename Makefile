# Figurehead-FIB build and test entry points

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
RTL_FILES := $(shell cat rtl/fhd.f)
CHK_FILES := $(wildcard rtl/chk/*.sv)
TB_FILES := dv/tb/fhd_tb_pkg.sv dv/tb/fhd_tb.sv +define+FHD_REGS_DPI dv/tests/fhd_regs_dpi.c
TB_DEPS := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tests/*.svh) dv/tests/fhd_regs_dpi.c sw/fhd_regs.h

VERILATOR_SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                       --x-assign unique --x-initial unique -O2 -j $(JOBS) --timescale 1ns/1ps

export TMPDIR := /tmp

.PHONY: all lint elab test tb clean synth capacity formal planted

all: lint elab test

# Lint the shipped build with Verilator and slang. slang is allowed one waiver: the RAM
# simulation model seeds its array from an initial block beside its always_ff.
lint:
	@echo "lint: verilator -Wall on fhd_top"
	verilator --lint-only -Wall -f rtl/fhd.f $(CHK_FILES) --top-module fhd_top
	@echo "lint: slang on fhd_top, default warnings as errors"
	slang -f rtl/fhd.f $(CHK_FILES) --top fhd_top -Werror --allow-dup-initial-drivers
	@echo "lint: passed"

# Elaborate in Yosys and reject latches, loops, undriven and multiply driven nets
elab:
	@mkdir -p $(BUILD)/elab
	@test -n "$(FLOW_HOME)" || { echo "elab: FLOW_HOME is not set"; exit 1; }
	yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl
	@echo "elab: passed"

# Build the top-level testbench
tb: $(BUILD)/tb/Vfhd_tb

$(BUILD)/tb/Vfhd_tb: $(RTL_FILES) $(CHK_FILES) $(TB_DEPS) rtl/fhd.f
	@mkdir -p $(BUILD)/tb
	verilator $(VERILATOR_SIM_FLAGS) -f rtl/fhd.f $(CHK_FILES) $(TB_FILES) \
	  -Idv/tb -Idv/tests --top-module fhd_tb -Mdir $(BUILD)/tb -o Vfhd_tb > $(BUILD)/tb/build.log 2>&1 \
	  || { tail -40 $(BUILD)/tb/build.log; exit 1; }

# Run unit and top-level tests
test: tb
	scripts/run_tests.sh $(BUILD)

clean:
	rm -rf $(BUILD)

# Prove the SymbiYosys properties at small sizes; anything but PASS fails
FORMAL_JOBS := $(basename $(notdir $(wildcard dv/formal/*.sby)))
FORMAL_PARALLEL ?= 4

# Run the proofs side by side. A job passes only on a PASS from sby, and a bounded job prints
# the depth of its .sby file.
formal:
	@mkdir -p $(BUILD)/formal
	@$(MAKE) --no-print-directory -k -j $(FORMAL_PARALLEL) $(addprefix formal-,$(FORMAL_JOBS))

formal-%:
	@echo "formal: $*, log $(BUILD)/formal/$*.log"
	@start=$$(date +%s); \
	(cd dv/formal && timeout 1800 sby -f -d $(abspath $(BUILD))/formal/$* $*.sby) \
	  > $(BUILD)/formal/$*.log 2>&1; \
	status=$$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' $(BUILD)/formal/$*.log | tail -n 1); \
	depth=$$(sed -n 's/^depth *\([0-9]*\)/\1/p' dv/formal/$*.sby); \
	echo "formal: $* $${status:-no result}$${depth:+ (bounded, depth $$depth)} in $$(( $$(date +%s) - start )) s"; \
	[ "$$status" = PASS ]

# Synthesize the full-size design with the OpenROAD flow
SYN_WORK := $(abspath $(BUILD))/syn
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_WORK)
	$(MAKE) -C $(SYN_WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
	  FHD_ROOT=$(CURDIR) WORK_HOME=$(SYN_WORK) FLOW_HOME=$(FLOW_HOME) synth
	scripts/synth_report.sh $(SYN_WORK)

# Route capacity runs outside CI, scale in percent of the rated tables
CAPACITY_SCALE ?= 100
CAPACITY_TESTS := capacity capacity_full capacity_churn

capacity: tb
	@mkdir -p $(BUILD)/capacity
	@for name in $(CAPACITY_TESTS); do \
	  echo "capacity: $$name at scale $(CAPACITY_SCALE), log $(BUILD)/capacity/$$name.log"; \
	  $(BUILD)/tb/Vfhd_tb +test=$$name +seed=1 +verilator+seed+1 +verilator+rand+reset+2 \
	    +scale=$(CAPACITY_SCALE) +timeout=2000000000 > $(BUILD)/capacity/$$name.log 2>&1 & \
	done; wait
	@failed=0; for name in $(CAPACITY_TESTS); do \
	  sed -n '/^== /,/^$$/p' $(BUILD)/capacity/$$name.log; \
	  line=$$(grep -E '^[0-9]+ passed, [0-9]+ failed' $(BUILD)/capacity/$$name.log | tail -n 1); \
	  echo "$$name: $${line:-no closing line}"; \
	  echo "$$line" | grep -q ' 0 failed' || failed=1; \
	done; exit $$failed

# Deliberate test bugs for the result-order check, each built in its own copy, outside CI
planted:
	JOBS=$(JOBS) dv/planted/run_planted.sh $(BUILD) $(PLANTED)
