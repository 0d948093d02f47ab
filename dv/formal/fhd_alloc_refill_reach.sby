# Level-4 pool of 5 words at the allocator proof sizes, read latency 1, following command script
# 2 of the harness with every grant at once. Covers a refill whose rest merges with the free
# block above it.

[options]
mode cover
depth 40

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FHD_REDUCED -D FHD_FLOP_REGFILES -D FHD_FORMAL_ALLOC fhd_pkg.sv fhd_alloc_pkg.sv fhd_alloc_pool_if.sv fhd_alloc_regfile.sv fhd_alloc_defer.sv fhd_alloc_list.sv fhd_alloc_node_lists.sv fhd_alloc_node_word.sv fhd_alloc_node.sv fhd_alloc_formal.sv -G POOL=4 -G ROWS=5 -G HELD=4 -G LATENCY=1 -G SCRIPT=2 --top fhd_alloc_formal
prep -top fhd_alloc_formal
memory_map
opt -fast
chformal -cover -remove c:*c_merge_below c:*c_merge_both c:*c_deferred_merge_both c:*c_lower_bump_merged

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
