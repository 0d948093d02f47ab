# Findability of a rule through a whole cuckoo move, at the move size set (FHD_FORMAL_MOVE: one
# IPv4 tuple of two rows per way, a two-entry stash, a cuckoo search of at most four reads and
# two moves), the smallest at which an insert must move a rule to succeed. The harness assumes:
#   - a starting table that the solver chooses, with every rule masked and in its own bucket or
#     in a stash entry that names its buckets, no rule twice, and the free map in step with
#     the rows;
#   - every rule of the table, the stash and the command with zero range references, rule ID,
#     priority and action (KEY_ONLY), so that rules differ by their DSCP key alone;
#   - the followed rule, chosen by the solver, in way 0 of the starting table, that bucket
#     full, and the rule's way-1 bucket with a free slot (SCENARIO=1);
#   - exactly one command (ONE_COMMAND), an insert of a rule that is in neither the table nor
#     the stash, whose way-0 bucket is the followed rule's and whose way-1 bucket is full;
#   - every other rule in the new rule's two buckets with its other bucket full, so that the
#     insert succeeds only by moving the followed rule to way 1;
#   - update cycles, which grant both banks and the stash together, and the fence open or
#     closed as the solver chooses in every cycle;
#   - tuple 0 configured as IPv4 with a DSCP-only mask, and no range checkers.
# Whenever the engine is idle, the harness also checks that no request, read or search of the
# command is left in it and that the table is consistent in the same sense as the starting
# table, so that a following command would start from a table this harness allows.
#
# fhd_aupd_pair_reach_long reaches the completed move, with the same harness and assumptions,
# at step 36, so depth 37 holds the whole move. Note that step 36 is also the earliest step at
# which the last write of the move can land. The bound therefore holds that write only when the
# command never waits for a grant or for the fence, and a command that waits lands it past the
# bound. The job uses the bit-level engine abc bmc3, which checks all 37 steps in one run in
# about 12 minutes. smtbmc took several minutes a step past step 20 with boolector and ran out
# of memory at step 22 with bitwuzla.

[options]
mode bmc
depth 37

[engines]
abc bmc3

[script]
read_slang -D SYNTHESIS -D FHD_REDUCED -D FHD_FORMAL -D FHD_FORMAL_MOVE fhd_pkg.sv fhd_h3_pkg.sv fhd_aupd_pkg.sv fhd_cmd_if.sv fhd_cfg_if.sv fhd_bank_if.sv fhd_stash_if.sv fhd_stat_if.sv fhd_h3_fold.sv fhd_aupd_hash.sv fhd_aupd_stash_scan.sv fhd_aupd_acl_slots.sv fhd_aupd_rows.sv fhd_aupd_free_map.sv fhd_aupd_search.sv fhd_aupd_path.sv fhd_aupd_seq.sv fhd_aupd.sv fhd_aupd_formal.sv -G SCENARIO=1 -G CHECK_IDLE=1 -G KEY_ONLY=1 -G ONE_COMMAND=1 --top fhd_aupd_formal
prep -top fhd_aupd_formal
select -set free_map w:u_aupd.u_path.u_free_map.free %ci1:+$dff[Q] t:$dff %i
select -assert-count 2 @free_map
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
