# Figurehead-FIB build and test entry points

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
RTL_FILES := $(shell cat rtl/fhd.f)
CHK_FILES := $(wildcard rtl/chk/*.sv)
TB_FILES := dv/tb/fhd_tb_pkg.sv dv/tb/fhd_tb.sv dv/tb/fhd_tb_memory_backdoor.sv \
            +define+FHD_REGS_DPI dv/tests/fhd_regs_dpi.c
TB_DEPS := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tests/*.svh) dv/tests/fhd_regs_dpi.c sw/fhd_regs.h

VERILATOR_SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                       --x-assign unique --x-initial unique -O2 -j $(JOBS) --timescale 1ns/1ps

export TMPDIR := /tmp

.PHONY: all lint elab test tb tb-reduced clean synth capacity planted coverage formal formal-long mutants

all: lint elab test

# Lint the shipped build with Verilator and slang. slang is allowed one waiver: the RAM
# simulation model seeds its array from an initial block beside its always_ff.
lint:
	@echo "lint: verilator -Wall on fhd_top"
	verilator --lint-only -Wall -f rtl/fhd.f $(CHK_FILES) --top-module fhd_top
	@echo "lint: slang on fhd_top, default warnings as errors"
	slang -f rtl/fhd.f $(CHK_FILES) --top fhd_top -Werror --allow-dup-initial-drivers
	@echo "lint: passed"

# Elaborate each shipped build in its own Yosys process, side by side, and reject latches,
# loops, undriven and multiply driven nets
ELAB_BUILDS := full reduced
ELAB_JOBS ?= 2

elab:
	@test -n "$(FLOW_HOME)" || { echo "elab: FLOW_HOME is not set"; exit 1; }
	@$(MAKE) --no-print-directory -k -j $(ELAB_JOBS) $(addprefix elab-,$(ELAB_BUILDS))
	@echo "elab: passed"

elab-full: ELAB_ARGS :=
elab-reduced: ELAB_ARGS := -D FHD_REDUCED

elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "elab: $* build of fhd_top, log $(BUILD)/elab/$*.log"
	@start=$$(date +%s); \
	if FHD_ELAB_TOP=fhd_top FHD_ELAB_ARGS="$(ELAB_ARGS)" yosys -q -l $(BUILD)/elab/$*.log -c syn/elab.tcl; then \
	  echo "elab: $* passed in $$(( $$(date +%s) - start )) s"; \
	else \
	  echo "elab: $* FAILED in $$(( $$(date +%s) - start )) s"; exit 1; \
	fi

# Build the top-level testbench
tb: $(BUILD)/tb/Vfhd_tb

$(BUILD)/tb/Vfhd_tb: $(RTL_FILES) $(CHK_FILES) $(TB_DEPS) rtl/fhd.f
	@mkdir -p $(BUILD)/tb
	verilator $(VERILATOR_SIM_FLAGS) -f rtl/fhd.f $(CHK_FILES) $(TB_FILES) \
	  -Idv/tb -Idv/tests --top-module fhd_tb -Mdir $(BUILD)/tb -o Vfhd_tb > $(BUILD)/tb/build.log 2>&1 \
	  || { tail -40 $(BUILD)/tb/build.log; exit 1; }

# Build the top-level testbench at the reduced sizes, for the tests that need small pools
tb-reduced: $(BUILD)/tb_reduced/Vfhd_tb

$(BUILD)/tb_reduced/Vfhd_tb: $(RTL_FILES) $(CHK_FILES) $(TB_DEPS) rtl/fhd.f
	@mkdir -p $(BUILD)/tb_reduced
	verilator $(VERILATOR_SIM_FLAGS) +define+FHD_REDUCED -f rtl/fhd.f $(CHK_FILES) $(TB_FILES) \
	  -Idv/tb -Idv/tests --top-module fhd_tb -Mdir $(BUILD)/tb_reduced -o Vfhd_tb \
	  > $(BUILD)/tb_reduced/build.log 2>&1 || { tail -40 $(BUILD)/tb_reduced/build.log; exit 1; }

# Run unit and top-level tests. The script builds the top-level testbench beside the unit benches.
# With COVERAGE=1 the suite runs on the coverage builds instead and leaves its data for make
# coverage, so that CI runs every test once.
COVERAGE ?= 0

ifeq ($(COVERAGE),1)
test:
	@rm -rf $(COVERAGE_DIR)/data $(COVERAGE_DIR)/logs && mkdir -p $(COVERAGE_DIR)/data
	@echo "test: running the suite on the coverage builds, data in $(COVERAGE_DIR)/data"
	PATH=$(COVERAGE_PATH) FHD_COVERAGE_JOBS=2 FHD_COVERAGE_DIR=$(abspath $(COVERAGE_DIR)/data) \
	  JOBS=$(COVERAGE_JOBS) scripts/run_tests.sh $(COVERAGE_DIR) $(COVERAGE_DIR)/tb/Vfhd_tb \
	  $(COVERAGE_DIR)/tb_reduced/Vfhd_tb BUILD=$(BUILD) COVERAGE_JOBS=$(COVERAGE_JOBS)
else
test:
	scripts/run_tests.sh $(BUILD) tb tb-reduced BUILD=$(BUILD) JOBS=$(JOBS)
endif

clean:
	rm -rf $(BUILD)

# Deliberate one-line RTL faults of dv/mutants/mutants.tsv, each built in its own copy with up to
# four build threads. A copy starts from an unchanged build of its testbench and recompiles only
# the code that its fault changes, and its test stops at the first failure message. The target fails
# when a row does not build, its text is not at its recorded line, or it is neither killed nor
# waived. MUTANT_ARGS=--reuse=unit/rupd takes the route update bench from scripts/mutants.py base.
MUTANT_JOBS ?= $(shell echo $$(( $(JOBS) / 2 > 0 ? $(JOBS) / 2 : 1 )))
MUTANT_ARGS ?=

mutants:
	scripts/mutants.py run --build $(BUILD) --jobs $(MUTANT_JOBS) $(MUTANT_ARGS)

# Prove the SymbiYosys properties at small sizes; anything but PASS fails. Jobs whose name ends
# in _long run deeper bounds than CI has time for, and only through make formal-long.
FORMAL_LONG_JOBS := $(basename $(notdir $(wildcard dv/formal/*_long.sby)))
FORMAL_JOBS := $(filter-out $(FORMAL_LONG_JOBS),$(basename $(notdir $(wildcard dv/formal/*.sby))))
FORMAL_PARALLEL ?= 4
FORMAL_TIMEOUT ?= 3600
FORMAL_LONG_TIMEOUT ?= 10800

# Run the proofs side by side. A job passes only on a PASS from sby. A bounded job prints the
# depth of its .sby file, and a cover job prints the depth within which every cover was reached.
formal:
	@mkdir -p $(BUILD)/formal
	@$(MAKE) --no-print-directory -k -j $(FORMAL_PARALLEL) $(addprefix formal-,$(FORMAL_JOBS))

formal-long:
	@test -n "$(FORMAL_LONG_JOBS)" || { echo "formal-long: no job in dv/formal ends in _long"; exit 1; }
	@mkdir -p $(BUILD)/formal
	@$(MAKE) --no-print-directory -k -j $(FORMAL_PARALLEL) FORMAL_TIMEOUT=$(FORMAL_LONG_TIMEOUT) \
	  $(addprefix formal-,$(FORMAL_LONG_JOBS))

formal-%:
	@mkdir -p $(BUILD)/formal
	@echo "formal: $*, log $(BUILD)/formal/$*.log"
	@start=$$(date +%s); \
	(cd dv/formal && timeout $(FORMAL_TIMEOUT) sby -f -d $(abspath $(BUILD))/formal/$* $*.sby) \
	  > $(BUILD)/formal/$*.log 2>&1; \
	status=$$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' $(BUILD)/formal/$*.log | tail -n 1); \
	depth=$$(sed -n 's/^depth *\([0-9]*\)/\1/p' dv/formal/$*.sby); \
	kind=$$(sed -n 's/^mode *cover/cover/p' dv/formal/$*.sby); \
	echo "formal: $* $${status:-no result}$${depth:+ ($${kind:-bounded}, depth $$depth)} in $$(( $$(date +%s) - start )) s"; \
	[ "$$status" = PASS ]

# Synthesize the full-size design with the OpenROAD flow and time it (outside CI). A negative
# setup slack fails the target.
SYN_WORK := $(abspath $(BUILD))/syn
FLOW_ARGS = -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) FHD_ROOT=$(CURDIR) \
  FLOW_HOME=$(FLOW_HOME)

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_WORK)
	$(MAKE) -C $(SYN_WORK) $(FLOW_ARGS) FHD_REDUCED=0 WORK_HOME=$(SYN_WORK) synth
	scripts/synth_report.sh $(SYN_WORK) fhd --judge

# Lay out the reduced-size build part by part with the OpenROAD flow (outside CI). The whole
# block is far past 40,000 cells, so each unit is laid out alone through its flat-port wrapper,
# and a unit past 40,000 cells in parts. make pnr lays out every part, PNR_JOBS at a time, then
# synthesizes the whole reduced block and runs the gate-level checks on its netlist, and fails
# if any of these fails. make pnr FHD_UNIT=res lays out one part.
PNR_UNITS := ctl key res trie_head trie_tail acl_lookup acl_stash aupd_rows aupd_path aupd_core \
  aupd_stash_scan rupd_walk rupd_skip rupd_seq rupd_ports rupd_blocks alloc
PNR_JOBS ?= 2
FHD_UNIT ?=
PNR_NICKNAME := fhd_reduced$(if $(FHD_UNIT),_$(FHD_UNIT))
PNR_WORK := $(abspath $(BUILD))/pnr$(if $(FHD_UNIT),_$(FHD_UNIT))

.PHONY: pnr pnr-synth gate
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
ifeq ($(FHD_UNIT),)
	@echo "pnr: laying out $(words $(PNR_UNITS)) parts, $(PNR_JOBS) at a time: $(PNR_UNITS)"
	@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) $(addprefix pnr-unit-,$(PNR_UNITS)) || true
	@echo "pnr: synthesizing the whole reduced block for the gate-level checks"
	@gate=passed; { $(MAKE) --no-print-directory pnr-synth && $(MAKE) --no-print-directory gate; } \
	  || gate=FAILED; \
	failed=0; for unit in $(PNR_UNITS); do \
	  verdict=$$(cat $(abspath $(BUILD))/pnr_$$unit/verdict 2> /dev/null); \
	  echo "pnr: $$unit $${verdict:-FAILED, no verdict}"; \
	  [ "$$verdict" = passed ] || failed=1; \
	done; \
	echo "pnr: gate-level checks of the whole reduced netlist $$gate"; \
	[ "$$gate" = passed ] || failed=1; \
	[ $$failed = 0 ] && echo "pnr: passed" || { echo "pnr: FAILED"; exit 1; }
else
	@$(MAKE) --no-print-directory pnr-unit-$(FHD_UNIT) PNR_LOG=
	@[ "$$(cat $(PNR_WORK)/verdict)" = passed ]
endif

# One part: flow, synthesis figures and layout sign-off. The verdict file holds passed only when
# every step finished and the layout met every check. With PNR_LOG set (as make pnr does) the
# output goes to a log in the part's folder.
PNR_LOG ?= 1
pnr-unit-%:
	@test -f syn/fhd_$*_layout.sv || { echo "pnr: no wrapper syn/fhd_$*_layout.sv"; exit 1; }
	@work=$(abspath $(BUILD))/pnr_$*; mkdir -p $$work; rm -f $$work/verdict; \
	git describe --always --dirty --abbrev=12 > $$work/commit.txt 2>/dev/null || \
	  echo "not a git checkout" > $$work/commit.txt; \
	echo "pnr: laying out fhd_reduced_$* from $$(cat $$work/commit.txt), work in $$work"; \
	run() { \
	  start=$$(date +%s); \
	  $(MAKE) -C $$work $(FLOW_ARGS) FHD_REDUCED=1 FHD_UNIT=$* WORK_HOME=$$work finish && \
	  scripts/synth_report.sh $$work fhd_reduced_$* && \
	  scripts/pnr_report.sh $$work fhd_reduced_$*; \
	  status=$$?; \
	  echo "pnr: $* $$([ $$status = 0 ] && echo passed || echo FAILED) in $$(( $$(date +%s) - start )) s"; \
	  return $$status; \
	}; \
	if [ -n "$(PNR_LOG)" ]; then \
	  echo "pnr: $* log $$work/pnr.log"; run > $$work/pnr.log 2>&1; status=$$?; tail -n 1 $$work/pnr.log; \
	else \
	  run; status=$$?; \
	fi; \
	[ $$status = 0 ] && echo passed > $$work/verdict; \
	exit $$status

# Synthesis step of make pnr alone, for make gate and the cell counts of the reduced build. A
# negative setup slack before placement fails the target.
pnr-synth:
	@test -n "$(FLOW_HOME)" || { echo "pnr-synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_WORK)
	$(MAKE) -C $(PNR_WORK) $(FLOW_ARGS) FHD_REDUCED=1 FHD_UNIT=$(FHD_UNIT) WORK_HOME=$(PNR_WORK) \
	  synth
	scripts/synth_report.sh $(PNR_WORK) $(PNR_NICKNAME) --judge

# Simulate the reduced synthesized netlist (outside CI): reset from X in Icarus and the smoke test
# of the whole block in Verilator, or with FHD_UNIT the random test with that unit's netlist in
# place of its RTL (make gate FHD_UNIT=res). TEST picks another test.
gate:
	$(MAKE) -C dv/gate BUILD=$(abspath $(BUILD))/gate$(if $(FHD_UNIT),_$(FHD_UNIT)) UNIT=$(FHD_UNIT) \
	  NETLIST=$(PNR_WORK)/results/asap7/$(PNR_NICKNAME)/base/1_2_yosys.v JOBS=$(JOBS)

# Route capacity runs outside CI, scale in percent of the rated tables. capacity_full loads the
# whole rated table in prefix order, capacity_churn loads 90 percent in random order and churns it.
# CAPACITY_ARGS=+model_only prints the trie shape and the figure of merit without loading the block,
# and +replay (with +replay_list=FILE) predicts a load's refusals from the testbench's free lists.
CAPACITY_SCALE ?= 100
CAPACITY_TESTS ?= capacity_full capacity_churn
CAPACITY_ARGS ?=

capacity: tb
	@mkdir -p $(BUILD)/capacity
	@for name in $(CAPACITY_TESTS); do \
	  echo "capacity: $$name at scale $(CAPACITY_SCALE), log $(BUILD)/capacity/$$name.log"; \
	  $(BUILD)/tb/Vfhd_tb +test=$$name +seed=1 +verilator+seed+1 +verilator+rand+reset+2 \
	    +scale=$(CAPACITY_SCALE) +timeout=2000000000 $(CAPACITY_ARGS) > $(BUILD)/capacity/$$name.log 2>&1 & \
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

# Line, branch and cover point coverage of the RTL over the CI suite. Every Verilator build
# goes through dv/coverage/bin/verilator, which adds the collection flags and the exclusions
# and gives every run its own data file. The target fails when a test fails, when line or
# branch coverage is under 90 percent, or when a cover point bin is missed. COVERAGE_SUITE=0
# reports on the data of an earlier make test COVERAGE=1 instead of running the suite again.
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_JOBS ?= $(JOBS)
COVERAGE_SUITE ?= 1
COVERAGE_PATH := $(CURDIR)/dv/coverage/bin:$(PATH)
COVERAGE_FILES := $(wildcard dv/coverage/*.sv)
COVERAGE_DEPS := $(COVERAGE_FILES) dv/coverage/fhd_coverage.vlt dv/coverage/bin/verilator
$(COVERAGE_DIR)/tb/Vfhd_tb: $(RTL_FILES) $(CHK_FILES) $(TB_DEPS) rtl/fhd.f $(COVERAGE_DEPS)
	@mkdir -p $(COVERAGE_DIR)/tb
	@echo "coverage: building the testbench with coverage, log $(COVERAGE_DIR)/tb/build.log"
	PATH=$(COVERAGE_PATH) FHD_COVERAGE_JOBS=$(COVERAGE_JOBS) verilator $(VERILATOR_SIM_FLAGS) \
	  -f rtl/fhd.f $(CHK_FILES) $(TB_FILES) $(COVERAGE_FILES) -Idv/tb -Idv/tests -I. \
	  --top-module fhd_tb -Mdir $(COVERAGE_DIR)/tb -o Vfhd_tb > $(COVERAGE_DIR)/tb/build.log 2>&1 \
	  || { tail -40 $(COVERAGE_DIR)/tb/build.log; exit 1; }
$(COVERAGE_DIR)/tb_reduced/Vfhd_tb: $(RTL_FILES) $(CHK_FILES) $(TB_DEPS) rtl/fhd.f $(COVERAGE_DEPS)
	@mkdir -p $(COVERAGE_DIR)/tb_reduced
	PATH=$(COVERAGE_PATH) FHD_COVERAGE_JOBS=$(COVERAGE_JOBS) verilator $(VERILATOR_SIM_FLAGS) \
	  +define+FHD_REDUCED -f rtl/fhd.f $(CHK_FILES) $(TB_FILES) $(COVERAGE_FILES) -Idv/tb -Idv/tests -I. \
	  --top-module fhd_tb -Mdir $(COVERAGE_DIR)/tb_reduced -o Vfhd_tb \
	  > $(COVERAGE_DIR)/tb_reduced/build.log 2>&1 || { tail -40 $(COVERAGE_DIR)/tb_reduced/build.log; exit 1; }
coverage:
	@if [ "$(COVERAGE_SUITE)" != 0 ]; then \
	  $(MAKE) --no-print-directory test COVERAGE=1 || true; \
	else \
	  echo "coverage: reporting on the suite run in $(COVERAGE_DIR)"; \
	fi
	@summary=$$(cat $(COVERAGE_DIR)/logs/summary 2> /dev/null); \
	[ -n "$$summary" ] || { echo "coverage: FAILED, no finished suite run in $(COVERAGE_DIR)"; exit 1; }; \
	echo "coverage: suite $$summary"; \
	suite=0; echo "$$summary" | grep -q ' 0 failed$$' || suite=1; \
	echo "coverage: merging $$(ls $(COVERAGE_DIR)/data | wc -l) data files"; \
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/data/*.dat || exit 1; \
	report=0; scripts/coverage_report.py $(COVERAGE_DIR)/merged.dat \
	  --exclusions dv/coverage/fhd_coverage.vlt --uncovered $(COVERAGE_DIR)/uncovered.txt || report=1; \
	[ $$suite -eq 0 ] || echo "coverage: FAILED, the suite has failing tests"; \
	[ $$suite -eq 0 ] && [ $$report -eq 0 ]
