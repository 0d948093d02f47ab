# The fence proof of fhd_rupd_fence, deep enough for a skip row split or merge. Both publish at
# step 43 at the earliest (fhd_rupd_reach_long), so depth 44 covers each up to its publication.

[options]
mode bmc
depth 44

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FHD_REDUCED fhd_pkg.sv fhd_alloc_pkg.sv fhd_rupd_pkg.sv fhd_bank_if.sv fhd_cmd_if.sv fhd_alloc_if.sv fhd_rupd_access_if.sv fhd_rupd_block_if.sv fhd_rupd_port_mux.sv fhd_rupd_ports.sv fhd_rupd_walk.sv fhd_rupd_copy.sv fhd_rupd_skip.sv fhd_rupd_fresh.sv fhd_rupd_seq.sv fhd_rupd_blocks.sv fhd_rupd_bus.sv fhd_rupd.sv fhd_rupd_formal.sv --top fhd_rupd_formal
prep -top fhd_rupd_formal

[files]
../../rtl/fhd_pkg.sv
../../rtl/fhd_alloc_pkg.sv
../../rtl/fhd_rupd_pkg.sv
../../rtl/fhd_bank_if.sv
../../rtl/fhd_cmd_if.sv
../../rtl/fhd_alloc_if.sv
../../rtl/fhd_rupd_access_if.sv
../../rtl/fhd_rupd_block_if.sv
../../rtl/fhd_rupd_port_mux.sv
../../rtl/fhd_rupd_ports.sv
../../rtl/fhd_rupd_walk.sv
../../rtl/fhd_rupd_copy.sv
../../rtl/fhd_rupd_skip.sv
../../rtl/fhd_rupd_fresh.sv
../../rtl/fhd_rupd_seq.sv
../../rtl/fhd_rupd_blocks.sv
../../rtl/fhd_rupd_bus.sv
../../rtl/fhd_rupd.sv
fhd_rupd_formal.sv
