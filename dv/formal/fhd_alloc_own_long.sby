# The result pool proof of fhd_alloc_own, eight steps deeper, for make formal-long. The memories
# are flattened into flip-flops, which the SMT solver handles far faster than arrays.

[options]
mode bmc
depth 20

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FHD_REDUCED -D FHD_FLOP_REGFILES fhd_pkg.sv fhd_alloc_pkg.sv fhd_alloc_pool_if.sv fhd_alloc_regfile.sv fhd_alloc_defer.sv fhd_alloc_list.sv fhd_alloc_node_lists.sv fhd_alloc_node_word.sv fhd_alloc_node.sv fhd_alloc_formal.sv --top fhd_alloc_formal
prep -top fhd_alloc_formal
memory_map
opt -fast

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
