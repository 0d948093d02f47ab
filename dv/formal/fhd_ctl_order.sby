# Unbounded proof by k-induction over sby's default of 20 steps, with the completion sink and
# the engines' latency free. Progress is asserted only while the sink and the engines have been
# fair, so fairness constrains no other property.

[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FHD_REDUCED fhd_pkg.sv fhd_slot_if.sv fhd_cmd_if.sv fhd_stat_if.sv fhd_ctl_slot.sv fhd_ctl_cmdbuf.sv fhd_ctl_decode.sv fhd_ctl_disp.sv fhd_ctl_cplq.sv fhd_ctl_regs.sv fhd_ctl.sv fhd_ctl_formal.sv --top fhd_ctl_formal
prep -top fhd_ctl_formal

[files]
../../rtl/fhd_pkg.sv
../../rtl/fhd_slot_if.sv
../../rtl/fhd_cmd_if.sv
../../rtl/fhd_stat_if.sv
../../rtl/fhd_ctl_slot.sv
../../rtl/fhd_ctl_cmdbuf.sv
../../rtl/fhd_ctl_decode.sv
../../rtl/fhd_ctl_disp.sv
../../rtl/fhd_ctl_cplq.sv
../../rtl/fhd_ctl_regs.sv
../../rtl/fhd_ctl.sv
fhd_ctl_formal.sv
