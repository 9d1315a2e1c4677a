set clock_period 2353
set setup_uncertainty 50
set hold_uncertainty 20

# external ports: inputs arrive and outputs are taken 30 % of the period
# from the edge
set port_max_fraction 0.3

# No port changes sooner than 10 ps after the edge, which is below the
# clock-to-output of the fastest register at the fast corner. Inputs assume
# it, and outputs are held to it with the hold uncertainty on top.
set port_earliest 10

create_clock -name core_clock -period $clock_period [get_ports i_clk]

# The ports stand for registers of the neighbouring units, whose clock comes
# through a tree like this unit's own, so port delays count from the arrival
# of the clock at one register of the unit, the first that the timer lists.
# Each corner takes that arrival from the tree as it is there. A virtual clock
# has one latency for both corners, so its fast corner checks would start an
# input with the earliest arrival and end an output with the latest, and every
# port would need delay cells for the gap between the corners.
set port_reference [lindex [all_registers -clock_pins] 0]

set_clock_uncertainty -setup $setup_uncertainty [all_clocks]

# Hold compares two arrivals of the same clock edge, so cycle jitter does not
# count against it, and after the clock tree its skew is in the propagated
# latencies. A 50 ps hold margin would pad every flop-to-flop connection of
# the delay lines, so hold keeps 20 ps.
set_clock_uncertainty -hold $hold_uncertainty [all_clocks]

# every port, the reset included
set inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set port_max [expr {$clock_period * $port_max_fraction}]
set_input_delay -clock core_clock -reference_pin $port_reference -max $port_max $inputs
set_input_delay -clock core_clock -reference_pin $port_reference -min $port_earliest $inputs
set_output_delay -clock core_clock -reference_pin $port_reference -max $port_max [all_outputs]
set_output_delay -clock core_clock -reference_pin $port_reference -min [expr {-$port_earliest}] [all_outputs]

set_load 2.0 [all_outputs]

# Ports between two layout runs take the budget of their boundary instead. A
# boundary time is when the driving run's output must have settled and when
# the receiving run takes its input to arrive, so the two runs share exactly
# one period less the setup uncertainty. The table between the two marker
# lines is written by syn/port_budgets.py (make budgets), by unit and port bus
# in ps.
# port budgets begin
set port_budgets [dict create]
dict set port_budgets sk_csr {
  i_bounds_done 1086
  i_bounds_ok 1137
  i_commit_rsp 754
  i_corr_last_lane 1106
  i_corr_last_mem_id 1072
  i_corr_last_row 1008
  i_corr_last_valid 1108
  i_corrected 1174
  i_default_staged 1757
  i_epoch 1220
  i_events 1125
  i_fail_action 1017
  i_fail_next_hop 1004
  i_image_error 1088
  i_init_done 150
  i_inject_armed 1140
  i_keys_accepted 1167
  i_log_overflow 1141
  i_lost_count 1120
  i_meter_apply_ready 706
  i_meter_cmd_ready 1223
  i_meter_cmd_rsp 874
  i_meter_commit_clock 1006
  i_meter_peak_clock 994
  i_meter_sweep_passes 996
  i_next_hop_staged 1744
  i_region_bounds 1794
  i_region_pending 1988
  i_region_state 1506
  i_route_select_staged 1731
  i_scrub_passes 1019
  i_snap_busy 1115
  i_snap_bytes 1014
  i_snap_flags 1082
  i_snap_packets 1010
  i_snap_valid 1106
  i_spill_load_ok 1894
  i_spill_state 1549
  i_stats_saturated 1096
  i_ue_count 1103
  i_ue_head_lane 1361
  i_ue_head_mem_id 1360
  i_ue_head_row 1331
  i_ue_head_scrub 1336
  i_ue_head_valid 1187
  i_ue_lost 1103
  i_uncorrectable 1091
  i_update_idle 1264
  o_bounds_write 1587
  o_commit_req 1614
  o_default_select 811
  o_default_write 1269
  o_desc_write 1342
  o_fail_hop_write 1556
  o_fail_write 1518
  o_inject 1516
  o_inject_arm 1317
  o_inject_lane 1229
  o_inject_mem_id 1291
  o_inject_pos0 1182
  o_inject_pos1 1182
  o_inject_two 1248
  o_meter_apply 1351
  o_meter_cmd 1107
  o_meter_profiles 1182
  o_meter_sweep_enable 641
  o_next_hop_write 1192
  o_region_index 433
  o_region_mem 612
  o_region_pipeline 435
  o_route_select_write 1467
  o_scrub_enable 1022
  o_scrub_interval 830
  o_snap 1474
  o_snap_rule 1108
  o_spill_disarm 1526
  o_spill_load 1268
  o_spill_select 677
  o_ue_pop 1320
}
dict set port_budgets sk_cut {
  i_error 1175
  i_index 861
  i_line_address 590
  i_line_decode 590
  i_mnt_cmd 150
  i_next_level 1284
  i_next_lookup 1663
  i_pointer 861
  o_error 1175
  o_index 828
  o_init_done 1183
  o_mnt_status 1101
  o_next_pointer 1284
  o_pointer 827
  o_report 1106
}
dict set port_budgets sk_ecc {
  i_action_report 1005
  i_inj_taken 1543
  i_inject 1516
  i_inject_arm 1317
  i_inject_lane 1229
  i_inject_mem_id 1291
  i_inject_pos0 1182
  i_inject_pos1 1182
  i_inject_two 1248
  i_meter_inj_taken 1152
  i_meter_report 1204
  i_mnt_status 935
  i_report 150
  i_scrub_enable 1022
  i_scrub_interval 830
  i_scrub_ready 1055
  i_ue_pop 1320
  o_corr_last_lane 1106
  o_corr_last_mem_id 1072
  o_corr_last_row 1008
  o_corr_last_valid 1108
  o_corrected 1174
  o_inj_arm 742
  o_inject_armed 1140
  o_log_overflow 1141
  o_lost_count 1120
  o_scrub_cmd 1153
  o_scrub_passes 1019
  o_ue_count 1103
  o_ue_head_lane 1361
  o_ue_head_mem_id 1360
  o_ue_head_row 1331
  o_ue_head_scrub 1336
  o_ue_head_valid 1187
  o_ue_lost 1103
  o_uncorrectable 1091
}
dict set port_budgets sk_ingress {
  i_init_done 150
  i_res_pop 1358
  o_key 1068
  o_keys_accepted 1167
}
dict set port_budgets sk_keyline {
  i_line 322
  i_root_epoch 626
  o_drain 1286
  o_line 590
}
dict set port_budgets sk_leaf {
  i_error 1174
  i_line_address 590
  i_line_match 590
  i_mnt_cmd 150
  i_next_level 2023
  i_next_lookup 640
  i_pointer 772
  o_init_done 1190
  o_mnt_status 1102
  o_report 1136
  o_result 689
}
dict set port_budgets sk_merge {
  i_line 590
  i_meter_rsp 582
  i_mnt_cmd 782
  i_spill_result 694
  i_tree_result 689
  o_events 1125
  o_init_done 1209
  o_meter 1421
  o_meter_class 694
  o_meter_req 808
  o_mnt_status 1059
  o_push 874
  o_report 1005
  o_result 1594
  o_route 1598
  o_stats 910
}
dict set port_budgets sk_meter {
  i_apply 1351
  i_class 694
  i_cmd 1107
  i_inj_arm 742
  i_profiles 1182
  i_req 808
  i_sweep_enable 641
  o_apply_ready 706
  o_cmd_ready 1223
  o_cmd_rsp 874
  o_commit_clock 1006
  o_init_done 1131
  o_inj_taken 1152
  o_peak_clock 994
  o_report 1204
  o_rsp 582
  o_sweep_passes 996
}
dict set port_budgets sk_mnt_join {
  i_status 1059
  o_status 935
}
dict set port_budgets sk_normalize {
  i_key 1068
  o_line 658
}
dict set port_budgets sk_resq {
  i_keep 874
  i_meter 1421
  i_push 924
  i_result 1594
  i_route 1598
  o_pop 1358
}
dict set port_budgets sk_root {
  i_commit_apply 882
  i_commit_point 1030
  i_default_select 811
  i_default_write 1269
  i_desc_write 1342
  i_fail_hop_write 1556
  i_fail_write 1518
  i_line 658
  i_next_hop_write 1192
  i_query 684
  i_route_select_write 1467
  o_default_staged 1757
  o_desc 811
  o_fail_action 1017
  o_fail_next_hop 1004
  o_line 322
  o_next_cut0 1663
  o_next_hop_staged 1744
  o_query_route_enabled 1583
  o_query_state 1682
  o_root_epoch 626
  o_route_select_staged 1731
}
dict set port_budgets sk_spill {
  i_commit_apply 882
  i_commit_point 1030
  i_disarm 1526
  i_drain 1336
  i_line 322
  i_load 1268
  i_select 677
  o_load_ok 1894
  o_result 694
  o_state 1549
}
dict set port_budgets sk_split {
  i_error 1175
  i_line_address 590
  i_line_decode 590
  i_mnt_cmd 150
  i_next_level 2023
  i_next_lookup 640
  i_pointer 827
  o_error 1174
  o_init_done 1185
  o_mnt_status 1101
  o_next_pointer 2023
  o_pointer 772
  o_report 1125
}
dict set port_budgets sk_stats {
  i_snap 1474
  i_snap_rule 1108
  i_stats 910
  o_init_done 1214
  o_saturated 1096
  o_snap_busy 1115
  o_snap_bytes 1014
  o_snap_flags 1082
  o_snap_packets 1010
  o_snap_valid 1106
}
dict set port_budgets sk_update {
  i_bounds_write 1587
  i_commit_req 1614
  i_drain 1336
  i_init_done 150
  i_inj_arm 742
  i_mnt_status 935
  i_query_route_enabled 1583
  i_query_state 1682
  i_region_index 433
  i_region_mem 612
  i_region_pipeline 435
  i_scrub_cmd 1153
  o_bounds_done 1086
  o_bounds_ok 1137
  o_commit_apply 882
  o_commit_point 1030
  o_commit_rsp 754
  o_epoch 1220
  o_idle 1264
  o_image_error 1088
  o_inj_taken 1543
  o_mnt_cmd 782
  o_query 684
  o_region_bounds 1794
  o_region_pending 1988
  o_region_state 1506
  o_scrub_ready 1055
}
# port budgets end

# synthesis gives the design as an object and the router as its name
set design [current_design]
if {![dict exists $port_budgets $design]} {
  catch {set design [get_property $design name]}
}
if {[dict exists $port_budgets $design]} {
  set boundary_end [expr {$clock_period - $setup_uncertainty}]
  dict for {port boundary} [dict get $port_budgets $design] {
    set pins [get_ports -quiet [list $port "$port\[*\]"]]
    if {[llength $pins] == 0} {
      error "port budget names $port, which $design does not have"
    }
    if {[string match i_* $port]} {
      set_input_delay -clock core_clock -reference_pin $port_reference -max $boundary $pins
    } else {
      set_output_delay -clock core_clock -reference_pin $port_reference -max [expr {$boundary_end - $boundary}] $pins
    }
  }
}
