# The harness of fhd_alloc_own_merge_long with free commands. Covers the first release that
# merges with a free block below it, which shows how deep a bounded proof must reach.

[options]
mode cover
depth 21

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FHD_REDUCED -D FHD_FLOP_REGFILES -D FHD_FORMAL_ALLOC fhd_pkg.sv fhd_alloc_pkg.sv fhd_alloc_pool_if.sv fhd_alloc_regfile.sv fhd_alloc_defer.sv fhd_alloc_list.sv fhd_alloc_node_lists.sv fhd_alloc_node_word.sv fhd_alloc_node.sv fhd_alloc_formal.sv -G POOL=4 -G ROWS=5 -G HELD=3 -G LATENCY=1 -G GRANT_AT_ONCE=1 --top fhd_alloc_formal
prep -top fhd_alloc_formal
memory_map
opt -fast
chformal -cover -remove c:*c_merge_above c:*c_merge_both c:*c_deferred_merge_both c:*c_lower_bump_merged c:*c_refill_rest_merged
chformal -assert -remove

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
