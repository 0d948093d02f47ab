# Level-4 pool of 5 words at the allocator proof sizes (FHD_FORMAL_ALLOC: four classes, 4-bit
# release stamps), release delay 4, queue depth 2, read latency 1, following command script 1 of
# the harness with every grant at once. Covers a deferred release that merges with free blocks
# below and above, and a release that lowers the bump pointer together with the block below.

[options]
mode cover
depth 58

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FHD_REDUCED -D FHD_FLOP_REGFILES -D FHD_FORMAL_ALLOC fhd_pkg.sv fhd_alloc_pkg.sv fhd_alloc_pool_if.sv fhd_alloc_regfile.sv fhd_alloc_defer.sv fhd_alloc_list.sv fhd_alloc_node_lists.sv fhd_alloc_node_word.sv fhd_alloc_node.sv fhd_alloc_formal.sv -G POOL=4 -G ROWS=5 -G HELD=4 -G LATENCY=1 -G SCRIPT=1 --top fhd_alloc_formal
prep -top fhd_alloc_formal
memory_map
opt -fast
chformal -cover -remove c:*c_refill_rest_merged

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
