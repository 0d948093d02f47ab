# A block unlinked by a publishing write at step 1 falls due at step 65, so depth 68 covers the
# first releases.

[options]
mode bmc
depth 68

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FHD_REDUCED fhd_pkg.sv fhd_alloc_pkg.sv fhd_alloc_defer.sv fhd_alloc_defer_formal.sv --top fhd_alloc_defer_formal
prep -top fhd_alloc_defer_formal

[files]
../../rtl/fhd_pkg.sv
../../rtl/fhd_alloc_pkg.sv
../../rtl/fhd_alloc_defer.sv
fhd_alloc_defer_formal.sv
