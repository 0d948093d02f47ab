# Findability of fhd_aupd_findable_long through a whole cuckoo move of the followed rule, with the
# same harness, sizes and command stream, and the move scenario (SCENARIO=1) on top of that
# job's assumptions. The starting table and the first command are narrowed so that the first
# insert must move the followed rule in one step:
#   - The followed rule is in way 0 of the starting table, that bucket is full, and the rule's
#     way-1 bucket has a free slot.
#   - The first command inserts a rule that is in neither the table nor the stash, whose way-0
#     bucket is the followed rule's and whose way-1 bucket is full.
#   - Every other rule in the new rule's two buckets has its other bucket full, so the followed
#     rule is the only one that a one-step path can move.
# These exclude every starting table in which the followed rule is in way 1 or in the stash, or
# has no free slot in its other bucket, and every first command other than such an insert, so a
# spill or a refill of the followed rule and paths of two or more moves are not reached by the
# first command. Later commands are any ACL inserts and deletes, as in fhd_aupd_findable_long.
#
# fhd_aupd_move_reach_long reaches the completed move by step 40, so depth 41 holds it. Traces
# are written by simulation, because the solver's own VCD writer takes minutes per step here.
# boolector is used because bitwuzla holds more than 4 GB from step 24 on and yices had not
# finished step 2 after three minutes.

[options]
mode bmc
depth 41
vcd_sim on

[engines]
smtbmc boolector

[script]
read_slang -D SYNTHESIS -D FHD_REDUCED -D FHD_FORMAL fhd_pkg.sv fhd_h3_pkg.sv fhd_aupd_pkg.sv fhd_cmd_if.sv fhd_cfg_if.sv fhd_bank_if.sv fhd_stash_if.sv fhd_stat_if.sv fhd_h3_fold.sv fhd_aupd_hash.sv fhd_aupd_stash_scan.sv fhd_aupd_acl_slots.sv fhd_aupd_rows.sv fhd_aupd_free_map.sv fhd_aupd_search.sv fhd_aupd_path.sv fhd_aupd_seq.sv fhd_aupd.sv fhd_aupd_formal.sv -G SCENARIO=1 --top fhd_aupd_formal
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
