# Level-4 node pool of 24 words with merging, release delay 4, queue depth 2, bank grants in any
# cycle and memory words that start with any contents. Depth 20 covers the reserve carving,
# takes that clear their end words and deferrals. Releases that merge lie deeper, and only
# fhd_alloc_own_merge_long reaches them, at the smaller sizes of FHD_FORMAL_ALLOC.

[options]
mode bmc
depth 20

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FHD_REDUCED -D FHD_FLOP_REGFILES fhd_pkg.sv fhd_alloc_pkg.sv fhd_alloc_pool_if.sv fhd_alloc_regfile.sv fhd_alloc_defer.sv fhd_alloc_list.sv fhd_alloc_node_lists.sv fhd_alloc_node_word.sv fhd_alloc_node.sv fhd_alloc_formal.sv -G POOL=4 --top fhd_alloc_formal
prep -top fhd_alloc_formal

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
