# ACL occupancy testbench, reference model only

SHELL := /bin/bash
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/aupd_occupancy
JOBS ?= $(shell nproc)
DRAWS ?= 40

VERILATOR ?= verilator
VERILATOR_FLAGS := --binary -Wno-fatal -Wno-lint -Wno-style -j $(JOBS)

SOURCES := $(ROOT)/rtl/fhd_pkg.sv $(ROOT)/rtl/fhd_h3_pkg.sv \
	$(ROOT)/dv/unit/aupd/fhd_aupd_ref_pkg.sv $(ROOT)/dv/unit/aupd_occupancy/fhd_aupd_occupancy_tb.sv

.PHONY: run build clean

run: build
	@echo "fhd_aupd_occupancy_tb draws 1 to $(DRAWS)"
	@$(BUILD)/obj/fhd_aupd_occupancy_tb +draws=$(DRAWS) 2>&1 | tee $(BUILD)/run.log; \
	status=$${PIPESTATUS[0]}; \
	if [ $$status -ne 0 ] || ! grep -q ', 0 failed$$' $(BUILD)/run.log; then \
	  echo "fhd_aupd_occupancy_tb FAILED, see $(BUILD)/run.log"; exit 1; fi

build: $(BUILD)/obj/fhd_aupd_occupancy_tb

$(BUILD)/obj/fhd_aupd_occupancy_tb: $(SOURCES)
	mkdir -p $(BUILD)/obj
	$(VERILATOR) $(VERILATOR_FLAGS) -Mdir $(BUILD)/obj --top-module fhd_aupd_occupancy_tb \
	  $(SOURCES) -o fhd_aupd_occupancy_tb

clean:
	rm -rf $(BUILD)
