# Result pool, release delay 4, queue depth 4, link words granted at once. Depth 12 covers
# takes from the bump region and from the reserve, frees, deferrals and the first releases
# from the deferred queue (step 8 at the earliest).

[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FHD_REDUCED fhd_pkg.sv fhd_alloc_pkg.sv fhd_stat_if.sv fhd_alloc_if.sv fhd_alloc_defer.sv fhd_alloc.sv fhd_alloc_formal.sv --top fhd_alloc_formal
prep -top fhd_alloc_formal

[files]
../../rtl/fhd_pkg.sv
../../rtl/fhd_alloc_pkg.sv
../../rtl/fhd_stat_if.sv
../../rtl/fhd_alloc_if.sv
../../rtl/fhd_alloc_defer.sv
../../rtl/fhd_alloc.sv
fhd_alloc_formal.sv
