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

.PHONY: all lint elab test tb clean synth capacity planted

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

# Synthesize the full-size design with the OpenROAD flow (outside CI)
NUM_CORES ?= $(JOBS)
SYN_WORK := $(abspath $(BUILD))/syn
FLOW_ARGS = -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) FHD_ROOT=$(CURDIR) \
  FLOW_HOME=$(FLOW_HOME) NUM_CORES=$(NUM_CORES)

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_WORK)
	$(MAKE) -C $(SYN_WORK) $(FLOW_ARGS) FHD_REDUCED=0 WORK_HOME=$(SYN_WORK) synth
	scripts/synth_report.sh $(SYN_WORK) fhd

# Lay out the reduced-size build with the OpenROAD flow (outside CI), or one unit of it through
# its flat-port wrapper (make pnr FHD_UNIT=res)
FHD_UNIT ?=
PNR_NICKNAME := fhd_reduced$(if $(FHD_UNIT),_$(FHD_UNIT))
PNR_WORK := $(abspath $(BUILD))/pnr$(if $(FHD_UNIT),_$(FHD_UNIT))

.PHONY: pnr gate
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_WORK)
	@test -z "$(FHD_UNIT)" || test -f syn/fhd_$(FHD_UNIT)_layout.sv || \
	  { echo "pnr: no wrapper syn/fhd_$(FHD_UNIT)_layout.sv"; exit 1; }
	$(MAKE) -C $(PNR_WORK) $(FLOW_ARGS) FHD_REDUCED=1 FHD_UNIT=$(FHD_UNIT) WORK_HOME=$(PNR_WORK) \
	  finish
	scripts/pnr_report.sh $(PNR_WORK) $(PNR_NICKNAME)

# Simulate the reduced synthesized netlist: smoke test and reset from X (outside CI)
gate:
	$(MAKE) -C dv/gate BUILD=$(abspath $(BUILD))/gate \
	  NETLIST=$(PNR_WORK)/results/asap7/fhd_reduced/base/1_2_yosys.v JOBS=$(JOBS)

# Route capacity runs outside CI, scale in percent of the rated tables. capacity_full loads the
# whole rated table in prefix order, capacity_churn loads 90 percent in random order and churns it.
CAPACITY_SCALE ?= 100
CAPACITY_TESTS ?= capacity_full capacity_churn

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
