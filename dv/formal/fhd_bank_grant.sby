[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FHD_REDUCED fhd_pkg.sv fhd_slot_if.sv fhd_bank_if.sv fhd_ram_sp.sv fhd_bank.sv fhd_ctl_slot.sv fhd_bank_formal.sv --top fhd_bank_formal
prep -top fhd_bank_formal

[files]
../../rtl/fhd_pkg.sv
../../rtl/fhd_slot_if.sv
../../rtl/fhd_bank_if.sv
../../rtl/fhd_ram_sp.sv
../../rtl/fhd_bank.sv
../../rtl/fhd_ctl_slot.sv
fhd_bank_formal.sv
