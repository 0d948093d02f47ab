# Findability of fhd_aupd_findable_long through a stash spill of the followed rule, with the
# same harness, sizes and command stream, and the spill scenario (SCENARIO=2) on top of that
# job's assumptions. The starting table and the first command are narrowed so that the first
# command, an insert of the followed rule, must spill it into the stash:
#   - The followed rule is in neither the table nor the stash at the start.
#   - Both of its buckets are full, and every rule in them has the other one as its own other
#     bucket, so the cuckoo search finds no path.
#   - At least one stash entry is free.
#   - The first command inserts the followed rule.
# These exclude every starting table in which the followed rule is present, in which a rule of
# its buckets could move elsewhere, or in which the stash is full, and every first command other
# than its insert, so a move or a refill of the followed rule is not reached by the first
# command and a TABLE_FULL refusal is not reached at all by it. Later commands are any ACL
# inserts and deletes, as in fhd_aupd_findable_long.
#
# The spill cannot complete by step 23 and fhd_aupd_spill_reach_long reaches it at step 26, so
# depth 27 holds it. The job uses the bit-level engine abc bmc3, which checks all 27 steps in
# about 24 minutes. On the current engine, with the stash read port, smtbmc with boolector held
# steps 0 to 15 and was still on step 16 after 37 minutes. Traces are written by simulation.

[options]
mode bmc
depth 27
vcd_sim on

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FHD_REDUCED -D FHD_FORMAL fhd_pkg.sv fhd_h3_pkg.sv fhd_aupd_pkg.sv fhd_cmd_if.sv fhd_cfg_if.sv fhd_bank_if.sv fhd_stash_if.sv fhd_stat_if.sv fhd_h3_fold.sv fhd_aupd_hash.sv fhd_aupd_stash_scan.sv fhd_aupd_acl_slots.sv fhd_aupd_rows.sv fhd_aupd_free_map.sv fhd_aupd_search.sv fhd_aupd_path.sv fhd_aupd_seq.sv fhd_aupd.sv fhd_aupd_formal.sv -G SCENARIO=2 --top fhd_aupd_formal
prep -top fhd_aupd_formal
select -set free_map w:u_aupd.u_path.u_free_map.free %ci1:+$dff[Q] t:$dff %i
select -assert-count 4 @free_map
select -set free_map_reset @free_map %ci1:+$dff[D] %ci1:+$mux[Y] t:$mux %i
select -assert-count 1 @free_map_reset
select -assert-count 1 @free_map_reset %ci1:+$mux[S] w:past_valid %i
rename -enumerate -pattern free_map_reset_% @free_map_reset
connect -port free_map_reset_0 \S 1'1
opt_clean

[files]
../../rtl/fhd_pkg.sv
../../rtl/fhd_h3_pkg.sv
../../rtl/fhd_aupd_pkg.sv
../../rtl/fhd_cmd_if.sv
../../rtl/fhd_cfg_if.sv
../../rtl/fhd_bank_if.sv
../../rtl/fhd_stash_if.sv
../../rtl/fhd_stat_if.sv
../../rtl/fhd_h3_fold.sv
../../rtl/fhd_aupd_hash.sv
../../rtl/fhd_aupd_stash_scan.sv
../../rtl/fhd_aupd_acl_slots.sv
../../rtl/fhd_aupd_rows.sv
../../rtl/fhd_aupd_free_map.sv
../../rtl/fhd_aupd_search.sv
../../rtl/fhd_aupd_path.sv
../../rtl/fhd_aupd_seq.sv
../../rtl/fhd_aupd.sv
fhd_aupd_formal.sv
