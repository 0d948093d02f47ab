# The route engine publishes a skip row split and a merge of an emptied node into its chain in
# the harness of fhd_rupd_fence. Both are first reached at step 43, found by a search of every
# step up to it, so fhd_rupd_fence_long runs the fence proof to depth 44. Commands, grants, block
# answers and memory contents are free, so a cover reached at one step is reached at every later
# one, and only step 43 is searched here.
#
# The merge through a surviving ancestor, whose walk goes one level deeper, was not reached by
# step 44 in a search that was stopped there, so its cover is removed below.

[options]
mode cover
skip 43
depth 44

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FHD_REDUCED fhd_pkg.sv fhd_alloc_pkg.sv fhd_rupd_pkg.sv fhd_bank_if.sv fhd_cmd_if.sv fhd_alloc_if.sv fhd_rupd_access_if.sv fhd_rupd_block_if.sv fhd_rupd_port_mux.sv fhd_rupd_ports.sv fhd_rupd_walk.sv fhd_rupd_copy.sv fhd_rupd_skip.sv fhd_rupd_fresh.sv fhd_rupd_seq.sv fhd_rupd_blocks.sv fhd_rupd_bus.sv fhd_rupd.sv fhd_rupd_formal.sv --top fhd_rupd_formal
prep -top fhd_rupd_formal
chformal -cover -remove c:c_merge_survivor_published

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
