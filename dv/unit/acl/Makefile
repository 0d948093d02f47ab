# ACL unit testbench

REPO := $(abspath ../../..)
BUILD ?= $(REPO)/build/acl
JOBS ?= $(shell nproc)

RTL := $(addprefix $(REPO)/, \
  rtl/fhd_pkg.sv rtl/fhd_acl_pkg.sv \
  rtl/fhd_slot_if.sv rtl/fhd_bank_if.sv rtl/fhd_cfg_if.sv rtl/fhd_probe_if.sv \
  rtl/fhd_acl_out_if.sv rtl/fhd_stash_if.sv \
  rtl/fhd_ram_sp.sv rtl/fhd_bank.sv \
  rtl/fhd_acl_match.sv rtl/fhd_acl_stash.sv rtl/fhd_acl_resolve.sv rtl/fhd_acl.sv \
  rtl/chk/fhd_bank_chk.sv rtl/chk/fhd_acl_chk.sv)
TB := fhd_acl_tb_if.sv fhd_acl_tb_pkg.sv fhd_acl_tb.sv

.PHONY: run build clean

run: build
	./run.sh $(BUILD)

build: $(BUILD)/sim/Vfhd_acl_tb

$(BUILD)/sim/Vfhd_acl_tb: $(RTL) $(TB)
	@mkdir -p $(BUILD)/sim
	@echo "acl unit: building with Verilator"
	verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	  --x-assign unique --x-initial unique -O2 -j $(JOBS) --timescale 1ns/1ps \
	  $(RTL) $(TB) --top-module fhd_acl_tb -Mdir $(BUILD)/sim -o Vfhd_acl_tb \
	  > $(BUILD)/sim/build.log 2>&1 || { tail -40 $(BUILD)/sim/build.log; exit 1; }

clean:
	rm -rf $(BUILD)/sim
