# ACL update engine unit testbench, IPv6 placement checked slot by slot

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/aupd_placement
JOBS ?= $(shell nproc)

.PHONY: run build clean

# Run the fill seed of the aupd bench with every IPv6 placement difference a failure
run build clean:
	@$(MAKE) -s --no-print-directory -C $(ROOT)/dv/unit/aupd $@ BUILD=$(BUILD) JOBS=$(JOBS) \
	  SEEDS=1 FILL_SEEDS=1 ARGS=+v6_placement
