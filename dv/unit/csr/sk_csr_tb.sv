module sk_csr_tb
  import sk_pkg::*;
#(
    parameter int PROFILES = 16,
    parameter int TREES = 4,
    parameter int LEAF_SIZE = 8,
    parameter int RULES = 32768,
    parameter int SPILL = 64,
    parameter int REGIONS = 2 * PROFILES,
    parameter int ROUTE_TABLES = 4,
    parameter int LANES = 1,
    localparam int LOST_W = $clog2(2 * (MAX_TREES * TREE_MEMS + 1) + 1)
) (
    input logic clk,
    input logic rst_n,

    // control port
    input  logic [CSR_ADDR_W-1:0] s_csr_awaddr,
    input  logic [           2:0] s_csr_awprot,
    input  logic                  s_csr_awvalid,
    output logic                  s_csr_awready,
    input  logic [          31:0] s_csr_wdata,
    input  logic [           3:0] s_csr_wstrb,
    input  logic                  s_csr_wvalid,
    output logic                  s_csr_wready,
    output logic [           1:0] s_csr_bresp,
    output logic                  s_csr_bvalid,
    input  logic                  s_csr_bready,
    input  logic [CSR_ADDR_W-1:0] s_csr_araddr,
    input  logic [           2:0] s_csr_arprot,
    input  logic                  s_csr_arvalid,
    output logic                  s_csr_arready,
    output logic [          31:0] s_csr_rdata,
    output logic [           1:0] s_csr_rresp,
    output logic                  s_csr_rvalid,
    input  logic                  s_csr_rready,

    // descriptors and actions
    output logic                     desc_write_valid,
    output logic                     desc_write_route,
    output logic [ROUTE_TABLE_W-1:0] desc_write_route_table,
    output logic [    PROFILE_W-1:0] desc_write_profile,
    output logic [       TREE_W-1:0] desc_write_tree,
    output logic [       DESC_W-1:0] desc_write_descriptor,
    output logic                     default_write_valid,
    output logic [    PROFILE_W-1:0] default_write_profile,
    output logic [ACTION_DATA_W-1:0] default_write_action,
    output logic [    PROFILE_W-1:0] default_select,
    input  logic [ACTION_DATA_W-1:0] default_staged,
    output logic                     fail_write_valid,
    output logic [ACTION_DATA_W-1:0] fail_write_action,
    input  logic [ACTION_DATA_W-1:0] fail_action,

    // route selects and next hops
    output logic                     route_select_write_valid,
    output logic [    PROFILE_W-1:0] route_select_write_profile,
    output logic [ROUTE_TABLE_W-1:0] route_select_write_ipv4_table,
    output logic                     route_select_write_ipv4_enable,
    output logic [ROUTE_TABLE_W-1:0] route_select_write_ipv6_table,
    output logic                     route_select_write_ipv6_enable,
    input  logic [ROUTE_TABLE_W-1:0] route_select_staged_ipv4_table,
    input  logic                     route_select_staged_ipv4_enable,
    input  logic [ROUTE_TABLE_W-1:0] route_select_staged_ipv6_table,
    input  logic                     route_select_staged_ipv6_enable,
    output logic                     next_hop_write_valid,
    output logic [    PROFILE_W-1:0] next_hop_write_profile,
    output logic [   NEXT_HOP_W-1:0] next_hop_write_next_hop,
    input  logic [   NEXT_HOP_W-1:0] next_hop_staged,
    output logic                     fail_hop_write_valid,
    output logic [   NEXT_HOP_W-1:0] fail_hop_write_next_hop,
    input  logic [   NEXT_HOP_W-1:0] fail_next_hop,

    // commits
    output logic                     commit_req_valid,
    output logic                     commit_req_route,
    output logic [ROUTE_TABLE_W-1:0] commit_req_route_table,
    output logic [    PROFILE_W-1:0] commit_req_profile,
    output logic [    MAX_TREES-1:0] commit_req_tree_mask,
    output logic                     commit_req_spill,
    input  logic                     commit_rsp_valid,
    input  logic [              3:0] commit_rsp_code,

    // regions
    output logic                bounds_write_valid,
    output logic [  TREE_W-1:0] bounds_write_pipeline,
    output logic [REGION_W-1:0] bounds_write_region,
    output logic [         3:0] bounds_write_mem,
    output logic [        31:0] bounds_write_bounds,
    input  logic                bounds_done,
    input  logic                bounds_ok,
    output logic [  TREE_W-1:0] region_pipeline,
    output logic [REGION_W-1:0] region_index,
    output logic [         3:0] region_mem,
    input  logic [        31:0] region_bounds,
    input  logic [         1:0] region_state,
    input  logic [        15:0] region_pending,

    // spill bank
    output logic                     spill_load_valid,
    output logic [SPILL_INDEX_W-1:0] spill_load_entry,
    output logic [    PROFILE_W-1:0] spill_load_owner,
    output logic [SPILL_ENTRY_W-1:0] spill_load_data,
    input  logic                     spill_load_ok,
    output logic                     spill_disarm_valid,
    output logic [SPILL_INDEX_W-1:0] spill_disarm_entry,
    output logic [SPILL_INDEX_W-1:0] spill_select,
    input  logic [             31:0] spill_state,

    // status and events
    input  logic                                    init_done,
    input  logic                                    update_idle,
    input  logic [                 KEY_COUNT_W-1:0] keys_accepted,
    input  logic [LANES*$bits(result_events_t)-1:0] events,
    input  logic                                    image_error,
    input  logic [                     EPOCH_W-1:0] epoch,
    output logic                                    irq,

    // scrubber, injection and error logs
    output logic                 scrub_enable,
    output logic [         15:0] scrub_interval,
    input  logic [         31:0] scrub_passes,
    output logic                 inject,
    output logic                 inject_arm,
    output logic [ MEM_ID_W-1:0] inject_mem_id,
    output logic [   LANE_W-1:0] inject_lane,
    output logic                 inject_two,
    output logic [INJ_POS_W-1:0] inject_pos0,
    output logic [INJ_POS_W-1:0] inject_pos1,
    input  logic                 inject_armed,
    input  logic                 corrected,
    input  logic                 corr_last_valid,
    input  logic [ MEM_ID_W-1:0] corr_last_mem_id,
    input  logic [    ROW_W-1:0] corr_last_row,
    input  logic [   LANE_W-1:0] corr_last_lane,
    output logic                 ue_pop,
    input  logic                 ue_head_valid,
    input  logic                 ue_head_scrub,
    input  logic [ MEM_ID_W-1:0] ue_head_mem_id,
    input  logic [    ROW_W-1:0] ue_head_row,
    input  logic [   LANE_W-1:0] ue_head_lane,
    input  logic [          3:0] ue_count,
    input  logic [         15:0] ue_lost,
    input  logic                 uncorrectable,
    input  logic                 log_overflow,
    input  logic [   LOST_W-1:0] lost_count,

    // statistics snapshot
    output logic                 snap,
    output logic [RULE_ID_W-1:0] snap_rule,
    input  logic                 snap_busy,
    input  logic                 snap_valid,
    input  logic [         31:0] snap_packets,
    input  logic [         39:0] snap_bytes,
    input  logic [          1:0] snap_flags,
    input  logic                 stats_saturated,

    // meters
    output logic                                             meter_cmd_valid,
    output logic [                                      1:0] meter_cmd_op,
    output logic [                            RULE_ID_W-1:0] meter_cmd_rule_id,
    output logic [                         RATE_CLASS_W-1:0] meter_cmd_class,
    output logic [                              METER_W-1:0] meter_cmd_peak_finish,
    output logic [                              METER_W-1:0] meter_cmd_commit_finish,
    input  logic                                             meter_cmd_ready,
    input  logic                                             meter_done,
    input  logic                                             meter_uncorrectable,
    input  logic [                         RATE_CLASS_W-1:0] meter_row_class,
    input  logic [                              METER_W-1:0] meter_row_peak_finish,
    input  logic [                              METER_W-1:0] meter_row_commit_finish,
    output logic [METER_PROFILES*$bits(meter_profile_t)-1:0] meter_profiles,
    output logic                                             meter_apply,
    input  logic                                             meter_apply_ready,
    input  logic [               METER_PROFILES*METER_W-1:0] meter_peak_clocks,
    input  logic [               METER_PROFILES*METER_W-1:0] meter_commit_clocks,
    output logic                                             meter_sweep_enable,
    input  logic [                                     31:0] meter_sweep_passes
);

  desc_write_t desc_write;
  default_write_t default_write;
  fail_write_t fail_write;
  route_select_write_t route_select_write;
  route_select_t route_select_staged;
  next_hop_write_t next_hop_write;
  fail_hop_write_t fail_hop_write;
  commit_req_t commit_req;
  commit_rsp_t commit_rsp;
  bounds_write_t bounds_write;
  mem_e region_mem_sel;
  spill_load_t spill_load;
  spill_disarm_t spill_disarm;
  meter_cmd_t meter_cmd;
  meter_cmd_rsp_t meter_cmd_rsp;
  meter_profile_t meter_profile[METER_PROFILES];
  logic [METER_W-1:0] meter_peak_clock[METER_PROFILES];
  logic [METER_W-1:0] meter_commit_clock[METER_PROFILES];

  always_comb begin
    meter_cmd_rsp.done = meter_done;
    meter_cmd_rsp.uncorrectable = meter_uncorrectable;
    meter_cmd_rsp.row.rate_class = meter_row_class;
    meter_cmd_rsp.row.peak_finish = meter_row_peak_finish;
    meter_cmd_rsp.row.commit_finish = meter_row_commit_finish;
    for (int profile = 0; profile < METER_PROFILES; profile++) begin
      meter_peak_clock[profile] = meter_peak_clocks[profile*METER_W+:METER_W];
      meter_commit_clock[profile] = meter_commit_clocks[profile*METER_W+:METER_W];
      meter_profiles[profile*$bits(meter_profile_t)+:$bits(meter_profile_t)] =
          meter_profile[profile];
    end
  end

  assign commit_rsp = '{valid: commit_rsp_valid, code: commit_code_e'(commit_rsp_code)};

  // lane l of the events on the bits from l times the width of one lane's events
  result_events_t lane_events[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_events[lane] =
          result_events_t'(events[lane*$bits(result_events_t)+:$bits(result_events_t)]);
    end
  end

  always_comb begin
    route_select_staged.ipv4_table  = route_select_staged_ipv4_table;
    route_select_staged.ipv4_enable = route_select_staged_ipv4_enable;
    route_select_staged.ipv6_table  = route_select_staged_ipv6_table;
    route_select_staged.ipv6_enable = route_select_staged_ipv6_enable;
  end

  sk_csr #(
      .PROFILES    (PROFILES),
      .TREES       (TREES),
      .LEAF_SIZE   (LEAF_SIZE),
      .RULES       (RULES),
      .SPILL       (SPILL),
      .REGIONS     (REGIONS),
      .ROUTE_TABLES(ROUTE_TABLES),
      .LANES       (LANES),
      .LOST_W      (LOST_W)
  ) u_csr (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_csr_awaddr         (s_csr_awaddr),
      .i_csr_awprot         (s_csr_awprot),
      .i_csr_awvalid        (s_csr_awvalid),
      .o_csr_awready        (s_csr_awready),
      .i_csr_wdata          (s_csr_wdata),
      .i_csr_wstrb          (s_csr_wstrb),
      .i_csr_wvalid         (s_csr_wvalid),
      .o_csr_wready         (s_csr_wready),
      .o_csr_bresp          (s_csr_bresp),
      .o_csr_bvalid         (s_csr_bvalid),
      .i_csr_bready         (s_csr_bready),
      .i_csr_araddr         (s_csr_araddr),
      .i_csr_arprot         (s_csr_arprot),
      .i_csr_arvalid        (s_csr_arvalid),
      .o_csr_arready        (s_csr_arready),
      .o_csr_rdata          (s_csr_rdata),
      .o_csr_rresp          (s_csr_rresp),
      .o_csr_rvalid         (s_csr_rvalid),
      .i_csr_rready         (s_csr_rready),
      .o_desc_write         (desc_write),
      .o_default_write      (default_write),
      .o_default_select     (default_select),
      .i_default_staged     (action_t'(default_staged)),
      .o_fail_write         (fail_write),
      .i_fail_action        (action_t'(fail_action)),
      .o_route_select_write (route_select_write),
      .i_route_select_staged(route_select_staged),
      .o_next_hop_write     (next_hop_write),
      .i_next_hop_staged    (next_hop_staged),
      .o_fail_hop_write     (fail_hop_write),
      .i_fail_next_hop      (fail_next_hop),
      .o_commit_req         (commit_req),
      .i_commit_rsp         (commit_rsp),
      .o_bounds_write       (bounds_write),
      .i_bounds_done        (bounds_done),
      .i_bounds_ok          (bounds_ok),
      .o_region_pipeline    (region_pipeline),
      .o_region_index       (region_index),
      .o_region_mem         (region_mem_sel),
      .i_region_bounds      (bounds_t'(region_bounds)),
      .i_region_state       (region_state_e'(region_state)),
      .i_region_pending     (region_pending),
      .o_spill_load         (spill_load),
      .i_spill_load_ok      (spill_load_ok),
      .o_spill_disarm       (spill_disarm),
      .o_spill_select       (spill_select),
      .i_spill_state        (spill_state),
      .i_init_done          (init_done),
      .i_update_idle        (update_idle),
      .i_keys_accepted      (keys_accepted),
      .i_events             (lane_events),
      .i_image_error        (image_error),
      .i_epoch              (epoch),
      .o_scrub_enable       (scrub_enable),
      .o_scrub_interval     (scrub_interval),
      .i_scrub_passes       (scrub_passes),
      .o_inject             (inject),
      .o_inject_arm         (inject_arm),
      .o_inject_mem_id      (inject_mem_id),
      .o_inject_lane        (inject_lane),
      .o_inject_two         (inject_two),
      .o_inject_pos0        (inject_pos0),
      .o_inject_pos1        (inject_pos1),
      .i_inject_armed       (inject_armed),
      .i_corrected          (corrected),
      .i_corr_last_valid    (corr_last_valid),
      .i_corr_last_mem_id   (corr_last_mem_id),
      .i_corr_last_row      (corr_last_row),
      .i_corr_last_lane     (corr_last_lane),
      .o_ue_pop             (ue_pop),
      .i_ue_head_valid      (ue_head_valid),
      .i_ue_head_scrub      (ue_head_scrub),
      .i_ue_head_mem_id     (ue_head_mem_id),
      .i_ue_head_row        (ue_head_row),
      .i_ue_head_lane       (ue_head_lane),
      .i_ue_count           (ue_count),
      .i_ue_lost            (ue_lost),
      .i_uncorrectable      (uncorrectable),
      .i_log_overflow       (log_overflow),
      .i_lost_count         (lost_count),
      .o_snap               (snap),
      .o_snap_rule          (snap_rule),
      .i_snap_busy          (snap_busy),
      .i_snap_valid         (snap_valid),
      .i_snap_packets       (snap_packets),
      .i_snap_bytes         (snap_bytes),
      .i_snap_flags         (snap_flags),
      .i_stats_saturated    (stats_saturated),
      .o_irq                (irq),
      .o_meter_cmd          (meter_cmd),
      .i_meter_cmd_ready    (meter_cmd_ready),
      .i_meter_cmd_rsp      (meter_cmd_rsp),
      .o_meter_profiles     (meter_profile),
      .o_meter_apply        (meter_apply),
      .i_meter_apply_ready  (meter_apply_ready),
      .i_meter_peak_clock   (meter_peak_clock),
      .i_meter_commit_clock (meter_commit_clock),
      .o_meter_sweep_enable (meter_sweep_enable),
      .i_meter_sweep_passes (meter_sweep_passes)
  );

  assign desc_write_valid = desc_write.valid;
  assign desc_write_route = desc_write.route;
  assign desc_write_route_table = desc_write.route_table;
  assign desc_write_profile = desc_write.profile;
  assign desc_write_tree = desc_write.tree;
  assign desc_write_descriptor = desc_write.descriptor;
  assign default_write_valid = default_write.valid;
  assign default_write_profile = default_write.profile;
  assign default_write_action = default_write.action;
  assign fail_write_valid = fail_write.valid;
  assign fail_write_action = fail_write.action;
  assign route_select_write_valid = route_select_write.valid;
  assign route_select_write_profile = route_select_write.profile;
  assign route_select_write_ipv4_table = route_select_write.select.ipv4_table;
  assign route_select_write_ipv4_enable = route_select_write.select.ipv4_enable;
  assign route_select_write_ipv6_table = route_select_write.select.ipv6_table;
  assign route_select_write_ipv6_enable = route_select_write.select.ipv6_enable;
  assign next_hop_write_valid = next_hop_write.valid;
  assign next_hop_write_profile = next_hop_write.profile;
  assign next_hop_write_next_hop = next_hop_write.next_hop;
  assign fail_hop_write_valid = fail_hop_write.valid;
  assign fail_hop_write_next_hop = fail_hop_write.next_hop;
  assign commit_req_valid = commit_req.valid;
  assign commit_req_route = commit_req.route;
  assign commit_req_route_table = commit_req.route_table;
  assign commit_req_profile = commit_req.profile;
  assign commit_req_tree_mask = commit_req.tree_mask;
  assign commit_req_spill = commit_req.spill;
  assign bounds_write_valid = bounds_write.valid;
  assign bounds_write_pipeline = bounds_write.pipeline;
  assign bounds_write_region = bounds_write.region;
  assign bounds_write_mem = bounds_write.mem;
  assign bounds_write_bounds = bounds_write.bounds;
  assign region_mem = region_mem_sel;
  assign spill_load_valid = spill_load.valid;
  assign spill_load_entry = spill_load.entry;
  assign spill_load_owner = spill_load.owner;
  assign spill_load_data = spill_load.data;
  assign spill_disarm_valid = spill_disarm.valid;
  assign spill_disarm_entry = spill_disarm.entry;
  assign meter_cmd_valid = meter_cmd.valid;
  assign meter_cmd_op = meter_cmd.op;
  assign meter_cmd_rule_id = meter_cmd.rule_id;
  assign meter_cmd_class = meter_cmd.row.rate_class;
  assign meter_cmd_peak_finish = meter_cmd.row.peak_finish;
  assign meter_cmd_commit_finish = meter_cmd.row.commit_finish;

endmodule
