# Publishing writes wait while a pool's deferred-free queue is full, and each command defers at
# most one block per pool right after its publishing write. No deferral then finds the queue
# full. Full-size queue and free delay, unbounded. The delay properties of the same harness run
# in fhd_alloc_release.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FHD_REDUCED fhd_pkg.sv fhd_alloc_pkg.sv fhd_alloc_defer.sv fhd_alloc_defer_formal.sv --top fhd_alloc_defer_formal
prep -top fhd_alloc_defer_formal
chformal -assert -remove c:a_release_delay c:a_release_bound

[files]
../../rtl/fhd_pkg.sv
../../rtl/fhd_alloc_pkg.sv
../../rtl/fhd_alloc_defer.sv
fhd_alloc_defer_formal.sv
