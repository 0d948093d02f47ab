# Ownership, balance and marker properties of fhd_alloc_own_node on a level-4 pool of 5 words at
# the allocator proof sizes (FHD_FORMAL_ALLOC: four classes, 4-bit release stamps), with three
# blocks in hand, release delay 4, queue depth 2, read latency 1 and every access granted at
# once. The first release that merges with the block below falls at step 20.

[options]
mode bmc
depth 23

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FHD_REDUCED -D FHD_FLOP_REGFILES -D FHD_FORMAL_ALLOC fhd_pkg.sv fhd_alloc_pkg.sv fhd_alloc_pool_if.sv fhd_alloc_regfile.sv fhd_alloc_defer.sv fhd_alloc_list.sv fhd_alloc_node_lists.sv fhd_alloc_node_word.sv fhd_alloc_node.sv fhd_alloc_formal.sv -G POOL=4 -G ROWS=5 -G HELD=3 -G LATENCY=1 -G GRANT_AT_ONCE=1 --top fhd_alloc_formal
prep -top fhd_alloc_formal
memory_map
opt -fast
chformal -cover -remove

[files]
../../rtl/fhd_pkg.sv
../../rtl/fhd_alloc_pkg.sv
../../rtl/fhd_alloc_pool_if.sv
../../rtl/fhd_alloc_regfile.sv
../../rtl/fhd_alloc_defer.sv
../../rtl/fhd_alloc_list.sv
../../rtl/fhd_alloc_node_lists.sv
../../rtl/fhd_alloc_node_word.sv
../../rtl/fhd_alloc_node.sv
fhd_alloc_formal.sv
