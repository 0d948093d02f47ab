# ACL update engine unit testbench

SHELL := /bin/bash
ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/aupd
JOBS ?= $(shell nproc)
SEEDS ?= 1 2 3
FILL_SEEDS ?= 1
ARGS ?=

VERILATOR ?= verilator
VERILATOR_FLAGS := --binary --timing --assert --x-assign unique --x-initial unique \
	-Wno-fatal -Wno-lint -Wno-style -j $(JOBS)

SOURCES := $(addprefix $(ROOT)/,$(shell cat $(ROOT)/dv/unit/aupd/fhd_aupd_tb.f))

.PHONY: run build clean

run: build
	@for seed in $(SEEDS); do \
	  fill=; for fill_seed in $(FILL_SEEDS); do [ $$seed = $$fill_seed ] && fill=+fill; done; \
	  echo "fhd_aupd_tb seed $$seed $$fill $(ARGS)"; \
	  $(BUILD)/obj/fhd_aupd_tb +verilator+rand+reset+2 +verilator+seed+$$seed +ram_seed=$$seed +draw=$$seed \
	    $$fill $(ARGS) 2>&1 | tee $(BUILD)/seed$$seed.log; status=$${PIPESTATUS[0]}; \
	  if [ $$status -ne 0 ] || ! grep -q ', 0 failed$$' $(BUILD)/seed$$seed.log; then \
	    echo "fhd_aupd_tb seed $$seed FAILED, see $(BUILD)/seed$$seed.log"; exit 1; fi; \
	done

build: $(BUILD)/obj/fhd_aupd_tb

$(BUILD)/obj/fhd_aupd_tb: $(SOURCES)
	mkdir -p $(BUILD)/obj
	$(VERILATOR) $(VERILATOR_FLAGS) -Mdir $(BUILD)/obj --top-module fhd_aupd_tb $(SOURCES) \
	  -o fhd_aupd_tb

clean:
	rm -rf $(BUILD)
