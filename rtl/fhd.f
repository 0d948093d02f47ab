rtl/fhd_pkg.sv
rtl/fhd_h3_pkg.sv
rtl/fhd_alloc_pkg.sv
rtl/fhd_rupd_pkg.sv
rtl/fhd_acl_pkg.sv
rtl/fhd_aupd_pkg.sv
rtl/fhd_slot_if.sv
rtl/fhd_bank_if.sv
rtl/fhd_cmd_if.sv
rtl/fhd_cfg_if.sv
rtl/fhd_walk_if.sv
rtl/fhd_probe_if.sv
rtl/fhd_host_if.sv
rtl/fhd_best_if.sv
rtl/fhd_acl_out_if.sv
rtl/fhd_stash_if.sv
rtl/fhd_stat_if.sv
rtl/fhd_alloc_if.sv
rtl/fhd_alloc_pool_if.sv
rtl/fhd_rupd_access_if.sv
rtl/fhd_h3_fold.sv
rtl/fhd_ram_sp.sv
rtl/fhd_bank.sv
rtl/fhd_key_cfg.sv
rtl/fhd_key_acl.sv
rtl/fhd_key.sv
rtl/fhd_trie_count.sv
rtl/fhd_trie_level.sv
rtl/fhd_trie.sv
rtl/fhd_acl_match.sv
rtl/fhd_acl_stash.sv
rtl/fhd_acl_resolve.sv
rtl/fhd_acl.sv
rtl/fhd_res_host.sv
rtl/fhd_res.sv
rtl/fhd_ctl_slot.sv
rtl/fhd_ctl_cmdbuf.sv
rtl/fhd_ctl_decode.sv
rtl/fhd_ctl_disp.sv
rtl/fhd_ctl_cplq.sv
rtl/fhd_ctl_regs.sv
rtl/fhd_ctl.sv
rtl/fhd_rupd_port_mux.sv
rtl/fhd_rupd_ports.sv
rtl/fhd_rupd_walk.sv
rtl/fhd_rupd_copy.sv
rtl/fhd_rupd_skip.sv
rtl/fhd_rupd.sv
rtl/fhd_alloc_defer.sv
rtl/fhd_alloc_regfile.sv
rtl/fhd_alloc_list.sv
rtl/fhd_alloc_node_lists.sv
rtl/fhd_alloc_node_word.sv
rtl/fhd_alloc_node.sv
rtl/fhd_alloc.sv
rtl/fhd_aupd_hash.sv
rtl/fhd_aupd_stash_scan.sv
rtl/fhd_aupd_acl_slots.sv
rtl/fhd_aupd_search.sv
rtl/fhd_aupd_free_map.sv
rtl/fhd_aupd_path.sv
rtl/fhd_aupd_seq.sv
rtl/fhd_aupd_rows.sv
rtl/fhd_aupd.sv
rtl/fhd_top.sv
