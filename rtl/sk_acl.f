sk_pkg.sv

// common
sk_fifo.sv

// memories
sk_ram_macro_1rw.sv
sk_ram_macro_1r1w.sv
sk_ram_mux.sv
sk_ram_1rw.sv
sk_ram_1r1w.sv
sk_secded_enc.sv
sk_secded_dec.sv
sk_ecc_mem.sv
sk_mnt_stage.sv

// lookup
sk_ingress.sv
sk_normalize.sv
sk_desc_bank.sv
sk_root.sv
sk_keyline.sv
sk_rule_match.sv
sk_tree_mem.sv
sk_tree_level.sv
sk_cut_index.sv
sk_cut.sv
sk_split.sv
sk_leaf_best.sv
sk_leaf.sv
sk_tree.sv
sk_spill.sv
sk_merge.sv
sk_lane.sv
sk_resq.sv

// update and control
sk_img_data.sv
sk_img_write.sv
sk_region_table.sv
sk_commit.sv
sk_mnt_join.sv
sk_mnt_head.sv
sk_update.sv
sk_csr_pkg.sv
sk_csr_counters.sv
sk_csr_write.sv
sk_csr_meter.sv
sk_csr_read.sv
sk_csr.sv

// ecc supervisor and statistics
sk_scrub.sv
sk_ecc_log.sv
sk_ecc.sv
sk_stats.sv

// meters
sk_meter_profiles.sv
sk_meter_mem.sv
sk_meter_loop.sv
sk_meter_issue.sv
sk_meter.sv

sk_acl_top.sv
