# The followed rule is moved whole from way 0 to way 1 by an insert that can succeed only by
# that move, at the move size set (FHD_FORMAL_MOVE). Same harness and assumptions as
# fhd_aupd_pair_findable_long. Once reached, the move holds while no command follows, so only
# the last step is searched.

[options]
mode cover
skip 36
depth 37

[engines]
smtbmc boolector

[script]
read_slang -D SYNTHESIS -D FHD_REDUCED -D FHD_FORMAL -D FHD_FORMAL_MOVE fhd_pkg.sv fhd_h3_pkg.sv fhd_aupd_pkg.sv fhd_cmd_if.sv fhd_cfg_if.sv fhd_bank_if.sv fhd_stash_if.sv fhd_stat_if.sv fhd_h3_fold.sv fhd_aupd_hash.sv fhd_aupd_stash_scan.sv fhd_aupd_acl_slots.sv fhd_aupd_rows.sv fhd_aupd_free_map.sv fhd_aupd_search.sv fhd_aupd_path.sv fhd_aupd_seq.sv fhd_aupd.sv fhd_aupd_formal.sv -G SCENARIO=1 -G KEY_ONLY=1 -G ONE_COMMAND=1 --top fhd_aupd_formal
prep -top fhd_aupd_formal
chformal -cover -remove c:c_spilled c:c_refilled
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
