# ACL occupancy testbench, reference model only

SHELL := /bin/bash
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/aupd_occupancy
JOBS ?= $(shell nproc)
FAMILY ?=
DRAWS ?= 1000
SEARCH_LIST ?=

VERILATOR ?= verilator
VERILATOR_FLAGS := --binary -Wno-fatal -Wno-lint -Wno-style -j $(JOBS)

SOURCES := $(ROOT)/rtl/fhd_pkg.sv $(ROOT)/rtl/fhd_h3_pkg.sv \
	$(ROOT)/dv/unit/aupd/fhd_aupd_ref_pkg.sv $(ROOT)/dv/unit/aupd_occupancy/fhd_aupd_occupancy_tb.sv

# An empty FAMILY passes no +family, which the testbench refuses, and an empty SEARCH_LIST
# leaves the model's own bound
PLUSARGS := $(if $(FAMILY),+family=$(FAMILY)) +draws=$(DRAWS) \
	$(if $(SEARCH_LIST),+search_list=$(SEARCH_LIST))

.PHONY: run build clean

run: build
	@echo "fhd_aupd_occupancy_tb $(PLUSARGS)"
	@$(BUILD)/obj/fhd_aupd_occupancy_tb $(PLUSARGS) 2>&1 | tee $(BUILD)/run.log; \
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
