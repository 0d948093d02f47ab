# Route update and allocator unit testbenches

REPO ?= $(abspath ../../..)
BUILD ?= $(REPO)/build/unit/rupd
SEED ?= 1
COMMANDS ?= 3000
OPERATIONS ?= 20000
JOBS ?= 2
LOGS ?= $(BUILD)

SHELL := /bin/bash

COMMON := \
	$(REPO)/rtl/fhd_pkg.sv \
	$(REPO)/rtl/fhd_alloc_pkg.sv \
	$(REPO)/rtl/fhd_rupd_pkg.sv \
	$(REPO)/rtl/fhd_stat_if.sv \
	$(REPO)/rtl/fhd_alloc_if.sv \
	$(REPO)/rtl/fhd_alloc_pool_if.sv \
	$(REPO)/rtl/fhd_rupd_access_if.sv \
	$(REPO)/rtl/fhd_alloc_defer.sv \
	$(REPO)/rtl/fhd_alloc_regfile.sv \
	$(REPO)/rtl/fhd_alloc_list.sv \
	$(REPO)/rtl/fhd_alloc_node_lists.sv \
	$(REPO)/rtl/fhd_alloc_node_word.sv \
	$(REPO)/rtl/fhd_alloc_node.sv \
	$(REPO)/rtl/fhd_alloc.sv \
	$(REPO)/rtl/chk/fhd_alloc_chk.sv

RUPD := \
	$(COMMON) \
	$(REPO)/rtl/fhd_slot_if.sv \
	$(REPO)/rtl/fhd_bank_if.sv \
	$(REPO)/rtl/fhd_cmd_if.sv \
	$(REPO)/rtl/fhd_ram_sp.sv \
	$(REPO)/rtl/fhd_bank.sv \
	$(REPO)/rtl/fhd_rupd_port_mux.sv \
	$(REPO)/rtl/fhd_rupd_ports.sv \
	$(REPO)/rtl/fhd_rupd_walk.sv \
	$(REPO)/rtl/fhd_rupd_copy.sv \
	$(REPO)/rtl/fhd_rupd_skip.sv \
	$(REPO)/rtl/fhd_rupd.sv \
	$(REPO)/rtl/chk/fhd_rupd_chk.sv \
	$(CURDIR)/fhd_rupd_tb.sv

ALLOC := \
	$(COMMON) \
	$(CURDIR)/fhd_alloc_tb.sv

# The benches spend most of their build in the C++ compiler, so the code that runs once is
# compiled without optimization, and the C++ is split finely so that a one-line change
# recompiles little
VERILATOR_FLAGS := --binary --timing --assert -j $(JOBS) -O2 --output-split 4000 \
	--x-assign unique --x-initial unique \
	-MAKEFLAGS "OPT_SLOW=-O0 OPT_FAST=-O1" \
	-Wno-fatal -Wno-lint -Wno-style

RUN_FLAGS := +verilator+quiet +verilator+rand+reset+2 +verilator+seed+$(SEED)

.PHONY: run run-built build clean

run: build
	@$(MAKE) -s --no-print-directory run-built

# Run both benches of a finished build, then add up their closing lines. CI builds this bench
# once and runs it from several targets, each with its own LOGS folder.
run-built:
	@mkdir -p $(LOGS)
	@echo "rupd unit: route commands into full, small and tight pools, seed $(SEED)"
	-@cd $(BUILD) && ./rupd/Vfhd_rupd_tb $(RUN_FLAGS) +commands=$(COMMANDS) 2>&1 | tee $(abspath $(LOGS))/rupd.log
	@echo "alloc unit: random block operations, seed $(SEED)"
	-@cd $(BUILD) && ./alloc/Vfhd_alloc_tb $(RUN_FLAGS) +operations=$(OPERATIONS) 2>&1 | tee $(abspath $(LOGS))/alloc.log
	@cat $(LOGS)/rupd.log $(LOGS)/alloc.log \
	  | awk '/^[0-9]+ passed, [0-9]+ failed$$/ { p += $$1; f += $$3; n++ } \
	         END { print p " passed, " f " failed"; exit (n != 2 || f != 0) }'

build:
	@mkdir -p $(BUILD)
	@$(MAKE) -s -j 1 $(BUILD)/rupd/Vfhd_rupd_tb $(BUILD)/alloc/Vfhd_alloc_tb

$(BUILD)/rupd/Vfhd_rupd_tb: $(RUPD)
	@echo "building the rupd bench"
	@verilator $(VERILATOR_FLAGS) $(RUPD) --top-module fhd_rupd_tb -Mdir $(BUILD)/rupd \
	  > $(BUILD)/rupd.build.log 2>&1 || { tail -20 $(BUILD)/rupd.build.log; exit 1; }

$(BUILD)/alloc/Vfhd_alloc_tb: $(ALLOC)
	@echo "building the allocator bench"
	@verilator $(VERILATOR_FLAGS) $(ALLOC) --top-module fhd_alloc_tb -Mdir $(BUILD)/alloc \
	  > $(BUILD)/alloc.build.log 2>&1 || { tail -20 $(BUILD)/alloc.build.log; exit 1; }

clean:
	rm -rf $(BUILD)
