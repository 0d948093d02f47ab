# An IPv4 rule of ACL tuple 0 is in one of its two buckets or in the stash in every cycle, as a
# lookup between two update cycles sees the table, until a delete of it is accepted. The rule
# is any rule in the starting table or any rule whose insert completes OK, and the commands
# are any ACL inserts and deletes, so cuckoo moves, stash spills and stash refills can occur.
#
# FHD_FORMAL selects the proof sizes on top of FHD_REDUCED: 10 rows per ACL bank, a 2-entry
# stash, and a search of at most 16 reads and 4 moves. The harness models both banks of tuple 0
# and the whole stash. The engine leaves reset with a starting table that the solver picks
# under these assumptions, which exclude every table and command not described here:
#   - Only tuple 0 is configured and commanded. It holds IPv4 rules and its mask keeps DSCP
#     alone, so its rules have 64 masked keys. Range references, rule ID, priority and action
#     are free. IPv6 rules, which span a tuple pair, are not covered.
#   - Every valid slot sits in its own bucket under the published H3 matrices, no rule is
#     present twice, and every bit of the engine's bucket free map agrees with its row.
#   - No host-route, tuple-mask or range-checker command is issued, so the per-tuple rule
#     counts, which start at zero whatever the table holds, are never used.
#   - A command is offered in every cycle. The ACL banks and the stash are granted together
#     in any cycle the solver picks, not only one cycle in six, read data returns at the
#     memory's latency, and the publication fence opens at any time.
#
# The free map's reset is cut below, after elaboration, so that the map starts from the
# table rather than all free. Nothing else in the engine is changed.
#
# The proof is bounded. Its depth holds a stash refill (fhd_aupd_reach_long) but not a move or a
# spill of the followed rule, which the move and spill scenarios carry through
# (fhd_aupd_move_findable_long, fhd_aupd_spill_findable_long). It runs only through
# make formal-long.

[options]
mode bmc
depth 20

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FHD_REDUCED -D FHD_FORMAL fhd_pkg.sv fhd_h3_pkg.sv fhd_aupd_pkg.sv fhd_cmd_if.sv fhd_cfg_if.sv fhd_bank_if.sv fhd_stash_if.sv fhd_stat_if.sv fhd_h3_fold.sv fhd_aupd_hash.sv fhd_aupd_stash_scan.sv fhd_aupd_acl_slots.sv fhd_aupd_rows.sv fhd_aupd_free_map.sv fhd_aupd_search.sv fhd_aupd_path.sv fhd_aupd_seq.sv fhd_aupd.sv fhd_aupd_formal.sv --top fhd_aupd_formal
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
