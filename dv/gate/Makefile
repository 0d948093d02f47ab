# Gate-level simulation of the reduced synthesized netlist

SHELL := /bin/bash
ROOT := $(abspath ../..)
BUILD ?= $(ROOT)/build/gate
JOBS ?= 2
SEED ?= 1
RUN_CYCLES ?= 3000
STDCELL := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
MODELS := $(ROOT)/dv/gate/fakeram7_2048x39.v $(ROOT)/dv/gate/fakeram7_256x256.v \
          $(ROOT)/dv/gate/fakeregfile_32x46.v

# Whole block (fhd_top), or one unit's netlist in the RTL of the others (UNIT=res)
UNIT ?=
ifeq ($(UNIT),)
NETLIST ?= $(ROOT)/build/pnr/results/asap7/fhd_reduced/base/1_2_yosys.v
NETLIST_TOP := fhd_top
TEST ?= smoke random
SIM_FILES :=
else
NETLIST ?= $(ROOT)/build/pnr_$(UNIT)/results/asap7/fhd_reduced_$(UNIT)/base/1_2_yosys.v
NETLIST_TOP := fhd_$(UNIT)_layout
TEST ?= random
SIM_FILES := $(filter-out rtl/fhd_$(UNIT).sv,$(shell cat $(ROOT)/rtl/fhd.f)) dv/gate/fhd_$(UNIT)_gate.sv
endif

VERILATOR_FLAGS := --binary --timing -Wno-fatal -Wno-lint -Wno-style --x-assign unique \
                   --x-initial unique -O2 -j $(JOBS) --timescale 1ns/1ps

.PHONY: all reset test

# Run the reset check before the test, also under make -j
.NOTPARALLEL: all

ifeq ($(UNIT),)
all: reset test
else
all: test
reset:
	@echo "gate: the reset check needs the whole block, run it without UNIT"
	@exit 1
endif

$(NETLIST):
	@echo "gate: no netlist at $(NETLIST), run make pnr-synth first"
	@exit 1

# Reset from X in Icarus with the ASAP7 cell models
$(BUILD)/reset.vvp: $(NETLIST) $(MODELS) fhd_gate_reset_tb.sv
	@mkdir -p $(BUILD)
	@echo "gate: compiling $(NETLIST) with the ASAP7 cell models in Icarus"
	iverilog -g2012 -o $@ -s fhd_gate_reset_tb fhd_gate_reset_tb.sv $(MODELS) $(NETLIST) \
	  $(wildcard $(STDCELL)/*RVT*.v) $(STDCELL)/empty.v > $(BUILD)/reset_build.log 2>&1 \
	  || { tail -20 $(BUILD)/reset_build.log; exit 1; }
	@! grep -E 'Port .* expects' $(BUILD)/reset_build.log

ifeq ($(UNIT),)
reset: $(BUILD)/reset.vvp
	@echo "gate: reset from X, log $(BUILD)/reset.log"
	vvp -n $< +run_cycles=$(RUN_CYCLES) > $(BUILD)/reset.log 2>&1 || { tail -20 $(BUILD)/reset.log; exit 1; }
	@grep '^gate reset:' $(BUILD)/reset.log | tail -n 4
	@grep -q '^gate reset: 1 passed, 0 failed' $(BUILD)/reset.log
endif

# Map the cells to logic from their Liberty functions for Verilator
$(BUILD)/netlist_logic.v: $(NETLIST)
	@mkdir -p $(BUILD)
	@echo "gate: mapping the cells of $(NETLIST_TOP) to logic"
	yosys -q -l $(BUILD)/map.log -p "\
	  read_liberty -ignore_miss_func $(filter-out %FAKE.lib,$(wildcard $(LIB_DIR)/asap7sc7p5t_*_RVT_TT_nldm_*.lib*)); \
	  read_liberty -lib $(LIB_DIR)/fakeram7_2048x39.lib $(LIB_DIR)/fakeram7_256x256.lib \
	    $(LIB_DIR)/fakeregfile_32x46.lib; \
	  read_verilog $(NETLIST); \
	  hierarchy -check -top $(NETLIST_TOP); \
	  opt_clean; \
	  write_verilog -noattr $@"

ifeq ($(UNIT),)
# Split the whole netlist into one file per module with legal names, and list the blocks under
# fhd_top. Make reads the list back and restarts.
$(BUILD)/blocks.mk: $(BUILD)/netlist_logic.v fhd_gate_rename.py
	@echo "gate: splitting the netlist into $(BUILD)/lib"
	rm -rf $(BUILD)/lib
	python3 fhd_gate_rename.py $< $(BUILD)/lib --top $(NETLIST_TOP) --blocks $@

ifneq ($(MAKECMDGOALS),reset)
-include $(BUILD)/blocks.mk
endif

# Build each block as its own Verilator library, because one model of the whole netlist does not
# fit the memory of a shared machine. Blocks build one after another with BLOCK_JOBS threads each,
# and their C++ is compiled at -O1 to save build time.
BLOCK_JOBS ?= 3
BLOCK_FLAGS := --cc --build -j $(BLOCK_JOBS) -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
               -O2 --timescale 1ns/1ps -MAKEFLAGS OPT_FAST=-O1
BLOCK_LIBS := $(foreach block,$(BLOCKS),$(abspath $(BUILD))/blocks/$(block)/lib$(block).a)
BLOCK_WRAPPERS := $(foreach block,$(BLOCKS),$(BUILD)/blocks/$(block)/$(block).sv)

$(BUILD)/blocks/%.sv: $(BUILD)/blocks.mk $(MODELS)
	@mkdir -p $(@D)
	@echo "gate: block $(notdir $*), log $(@D).log"
	@start=$$(date +%s); \
	verilator $(BLOCK_FLAGS) --lib-create $(notdir $*) --top-module $(notdir $*) \
	  $(BUILD)/lib/$(notdir $*).v -y $(BUILD)/lib $(MODELS) -Mdir $(@D) > $(@D).log 2>&1 \
	  || { tail -20 $(@D).log; exit 1; }; \
	echo "gate: block $(notdir $*) built in $$(( $$(date +%s) - start )) s"

# Top-level test through the class-based testbench, with every block a library
$(BUILD)/tb/Vfhd_tb: $(BUILD)/blocks.mk $(BLOCK_WRAPPERS) $(MODELS)
	@mkdir -p $(BUILD)/tb
	@echo "gate: building the testbench around the $(NETLIST_TOP) netlist, log $(BUILD)/tb/build.log"
	cd $(ROOT) && verilator $(VERILATOR_FLAGS) +define+FHD_REDUCED $(BLOCK_WRAPPERS) \
	  $(BUILD)/lib/$(NETLIST_TOP).v -y $(BUILD)/lib $(MODELS) dv/tb/fhd_tb_pkg.sv dv/tb/fhd_tb.sv \
	  +define+FHD_REGS_DPI dv/tests/fhd_regs_dpi.c $(BLOCK_LIBS) -Idv/tb -Idv/tests \
	  --top-module fhd_tb -Mdir $(BUILD)/tb -o Vfhd_tb > $(BUILD)/tb/build.log 2>&1 \
	  || { tail -40 $(BUILD)/tb/build.log; exit 1; }
else
# Top-level test through the class-based testbench, with the netlist in place of its RTL
$(BUILD)/tb/Vfhd_tb: $(BUILD)/netlist_logic.v $(MODELS) $(addprefix $(ROOT)/,$(SIM_FILES))
	@mkdir -p $(BUILD)/tb
	@echo "gate: building the testbench around the $(NETLIST_TOP) netlist, log $(BUILD)/tb/build.log"
	cd $(ROOT) && verilator $(VERILATOR_FLAGS) +define+FHD_REDUCED $(SIM_FILES) \
	  $(BUILD)/netlist_logic.v $(MODELS) dv/tb/fhd_tb_pkg.sv dv/tb/fhd_tb.sv \
	  +define+FHD_REGS_DPI dv/tests/fhd_regs_dpi.c -Idv/tb -Idv/tests --top-module fhd_tb \
	  -Mdir $(BUILD)/tb -o Vfhd_tb > $(BUILD)/tb/build.log 2>&1 \
	  || { tail -40 $(BUILD)/tb/build.log; exit 1; }
endif

test: $(BUILD)/tb/Vfhd_tb
	@status=0; \
	for name in $(TEST); do \
	  echo "gate: test $$name, seed $(SEED), log $(BUILD)/$$name.log"; \
	  $< +test=$$name +seed=$(SEED) +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	    +ram_seed=$(SEED) > $(BUILD)/$$name.log 2>&1; echo "exit $$?" >> $(BUILD)/$$name.log; \
	  grep -E '^[0-9]+ passed|walltime' $(BUILD)/$$name.log; \
	  grep -qE '^[0-9]+ passed, 0 failed' $(BUILD)/$$name.log && grep -qx 'exit 0' $(BUILD)/$$name.log \
	    || { echo "gate: test $$name failed"; status=1; }; \
	done; \
	exit $$status
