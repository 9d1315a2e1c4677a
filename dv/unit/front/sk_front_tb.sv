module sk_front_tb
  import sk_pkg::*;
#(
    parameter int PROFILES = 12,
    parameter int TREES = 4,
    parameter int RULES = 1024,
    parameter int ROUTE_TABLES = 4,
    parameter int LANES = 1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_hold,

    input  logic                        i_key_tvalid,
    output logic                        o_key_tready,
    input  logic [     LANES*KEY_W-1:0] i_key_tdata,
    input  logic [LANES*KEY_KEEP_W-1:0] i_key_tkeep,
    output logic [     KEY_COUNT_W-1:0] o_keys_accepted,

    output logic                        o_res_tvalid,
    input  logic                        i_res_tready,
    output logic [     LANES*RES_W-1:0] o_res_tdata,
    output logic [   LANES*TUSER_W-1:0] o_res_tuser,
    output logic [LANES*RES_KEEP_W-1:0] o_res_tkeep,

    input logic                     i_desc_write_valid,
    input logic                     i_desc_write_route,
    input logic [ROUTE_TABLE_W-1:0] i_desc_write_table,
    input logic [    PROFILE_W-1:0] i_desc_write_profile,
    input logic [       TREE_W-1:0] i_desc_write_tree,
    input logic                     i_desc_write_desc_valid,
    input logic [        ROW_W-1:0] i_desc_write_address,
    input logic [     REGION_W-1:0] i_desc_write_region,

    input  logic                     i_default_write_valid,
    input  logic [    PROFILE_W-1:0] i_default_write_profile,
    input  logic [ACTION_DATA_W-1:0] i_default_write_action,
    input  logic [    PROFILE_W-1:0] i_default_select,
    output logic [ACTION_DATA_W-1:0] o_default_staged,

    input  logic                     i_fail_write_valid,
    input  logic [ACTION_DATA_W-1:0] i_fail_write_action,
    output logic [ACTION_DATA_W-1:0] o_fail_action,

    input  logic                     i_route_select_write_valid,
    input  logic [    PROFILE_W-1:0] i_route_select_write_profile,
    input  logic [ROUTE_TABLE_W-1:0] i_route_select_write_ipv4_table,
    input  logic                     i_route_select_write_ipv4_enable,
    input  logic [ROUTE_TABLE_W-1:0] i_route_select_write_ipv6_table,
    input  logic                     i_route_select_write_ipv6_enable,
    output logic [ROUTE_TABLE_W-1:0] o_route_select_staged_ipv4_table,
    output logic                     o_route_select_staged_ipv4_enable,
    output logic [ROUTE_TABLE_W-1:0] o_route_select_staged_ipv6_table,
    output logic                     o_route_select_staged_ipv6_enable,
    input  logic                     i_next_hop_write_valid,
    input  logic [    PROFILE_W-1:0] i_next_hop_write_profile,
    input  logic [   NEXT_HOP_W-1:0] i_next_hop_write_next_hop,
    output logic [   NEXT_HOP_W-1:0] o_next_hop_staged,
    input  logic                     i_fail_hop_write_valid,
    input  logic [   NEXT_HOP_W-1:0] i_fail_hop_write_next_hop,
    output logic [   NEXT_HOP_W-1:0] o_fail_next_hop,

    input logic                     i_point_valid,
    input logic                     i_point_route,
    input logic [ROUTE_TABLE_W-1:0] i_point_table,
    input logic [    PROFILE_W-1:0] i_point_profile,
    input logic [    MAX_TREES-1:0] i_point_mask,
    input logic [      EPOCH_W-1:0] i_point_epoch,
    input logic                     i_apply_valid,
    input logic                     i_apply_route,
    input logic [ROUTE_TABLE_W-1:0] i_apply_table,
    input logic [    PROFILE_W-1:0] i_apply_profile,
    input logic [    MAX_TREES-1:0] i_apply_mask,
    input logic [      EPOCH_W-1:0] i_apply_epoch,

    input  logic [    PROFILE_W-1:0] i_query_profile,
    input  logic                     i_query_route,
    input  logic [ROUTE_TABLE_W-1:0] i_query_table,
    output logic [    MAX_TREES-1:0] o_query_armed,
    output logic [    MAX_TREES-1:0] o_query_shadow_valid,
    output logic [    MAX_TREES-1:0] o_query_active_valid,
    output logic                     o_query_route_enabled,

    output logic               o_drain_busy,
    output logic [EPOCH_W-1:0] o_drain_oldest,
    output logic [EPOCH_W-1:0] o_drain_root_epoch,

    output logic                                 o_mem_init_done,
    input  logic [         $bits(mnt_cmd_t)-1:0] i_mnt_cmd,
    output logic [LANES*$bits(mnt_status_t)-1:0] o_mnt_status,

    output logic [         LANES-1:0] o_report_valid,
    output logic [         LANES-1:0] o_report_uncorrectable,
    output logic [   LANES*ROW_W-1:0] o_report_row,
    output logic [LANES*MEM_ID_W-1:0] o_report_mem_id,

    output logic [          LANES-1:0] o_events_result,
    output logic [          LANES-1:0] o_events_hit,
    output logic [          LANES-1:0] o_events_spill_hit,
    output logic [          LANES-1:0] o_events_miss,
    output logic [          LANES-1:0] o_events_uncorrectable,
    output logic [          LANES-1:0] o_events_bad_key,
    output logic [          LANES-1:0] o_events_route_hit,
    output logic [          LANES-1:0] o_events_route_miss,
    output logic [          LANES-1:0] o_events_green,
    output logic [          LANES-1:0] o_events_yellow,
    output logic [          LANES-1:0] o_events_red,
    output logic [          LANES-1:0] o_stats_valid,
    output logic [LANES*RULE_ID_W-1:0] o_stats_rule_id,
    output logic [       LANES*16-1:0] o_stats_frame_length,

    output logic [             LANES-1:0] o_meter_req_valid,
    output logic [   LANES*RULE_ID_W-1:0] o_meter_req_rule_id,
    output logic [     LANES*FRAME_W-1:0] o_meter_req_frame_length,
    output logic [             LANES-1:0] o_meter_metered,
    output logic [LANES*RATE_CLASS_W-1:0] o_meter_rate_class
);

  localparam int STUB_DELAY = STAGE_MERGE - STAGE_CUT0;
  localparam int CONTROL_W = 64;

  lane_key_t lane_key[LANES];
  line_t line2[LANES];
  line_t line3[LANES];
  line_t line[LANES][LATENCY];
  descriptor_t root_desc[LANES][MAX_TREES];
  drain_t lane_drain[LANES];
  drain_t drain;
  logic [EPOCH_W-1:0] root_epoch;
  logic result_pop;
  logic [LANES-1:0] mem_init_done;

  desc_write_t desc_write;
  default_write_t default_write;
  action_t default_staged;
  fail_write_t fail_write;
  action_t fail_action;
  route_select_write_t route_select_write;
  route_select_t route_select_staged;
  next_hop_write_t next_hop_write;
  fail_hop_write_t fail_hop_write;
  commit_evt_t commit_point;
  commit_evt_t commit_apply;
  commit_query_t query;
  desc_state_t query_state[MAX_TREES];

  always_comb begin
    desc_write = '0;
    desc_write.valid = i_desc_write_valid;
    desc_write.route = i_desc_write_route;
    desc_write.route_table = i_desc_write_table;
    desc_write.profile = i_desc_write_profile;
    desc_write.tree = i_desc_write_tree;
    desc_write.descriptor.valid = i_desc_write_desc_valid;
    desc_write.descriptor.region = i_desc_write_region;
    desc_write.descriptor.pointer.level = LEVEL_LEAF;
    desc_write.descriptor.pointer.address = i_desc_write_address;

    default_write.valid = i_default_write_valid;
    default_write.profile = i_default_write_profile;
    default_write.action = action_t'(i_default_write_action);

    fail_write.valid = i_fail_write_valid;
    fail_write.action = action_t'(i_fail_write_action);

    route_select_write.valid = i_route_select_write_valid;
    route_select_write.profile = i_route_select_write_profile;
    route_select_write.select.ipv4_table = i_route_select_write_ipv4_table;
    route_select_write.select.ipv4_enable = i_route_select_write_ipv4_enable;
    route_select_write.select.ipv6_table = i_route_select_write_ipv6_table;
    route_select_write.select.ipv6_enable = i_route_select_write_ipv6_enable;

    next_hop_write.valid = i_next_hop_write_valid;
    next_hop_write.profile = i_next_hop_write_profile;
    next_hop_write.next_hop = i_next_hop_write_next_hop;

    fail_hop_write.valid = i_fail_hop_write_valid;
    fail_hop_write.next_hop = i_fail_hop_write_next_hop;

    commit_point = '0;
    commit_point.valid = i_point_valid;
    commit_point.route = i_point_route;
    commit_point.route_table = i_point_table;
    commit_point.profile = i_point_profile;
    commit_point.tree_mask = i_point_mask;
    commit_point.epoch = i_point_epoch;

    commit_apply = '0;
    commit_apply.valid = i_apply_valid;
    commit_apply.route = i_apply_route;
    commit_apply.route_table = i_apply_table;
    commit_apply.profile = i_apply_profile;
    commit_apply.tree_mask = i_apply_mask;
    commit_apply.epoch = i_apply_epoch;

    query.route = i_query_route;
    query.route_table = i_query_table;
    query.profile = i_query_profile;
  end

  sk_ingress #(
      .LANES(LANES)
  ) u_ingress (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_key_tvalid   (i_key_tvalid),
      .o_key_tready   (o_key_tready),
      .i_key_tdata    (i_key_tdata),
      .i_key_tkeep    (i_key_tkeep),
      .i_init_done    ((&mem_init_done) && !i_init_hold),
      .i_res_pop      (result_pop),
      .o_key          (lane_key),
      .o_keys_accepted(o_keys_accepted)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_normalize
    sk_normalize #(
        .PROFILES(PROFILES)
    ) u_normalize (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_key  (lane_key[lane]),
        .o_line (line2[lane])
    );
  end

  sk_root #(
      .PROFILES    (PROFILES),
      .TREES       (TREES),
      .ROUTE_TABLES(ROUTE_TABLES),
      .LANES       (LANES)
  ) u_root (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_line               (line2),
      .o_line               (line3),
      .o_desc               (root_desc),
      .o_next_cut0          (),
      .i_desc_write         (desc_write),
      .i_default_write      (default_write),
      .i_default_select     (i_default_select),
      .o_default_staged     (default_staged),
      .i_route_select_write (route_select_write),
      .i_next_hop_write     (next_hop_write),
      .o_route_select_staged(route_select_staged),
      .o_next_hop_staged    (o_next_hop_staged),
      .i_fail_write         (fail_write),
      .o_fail_action        (fail_action),
      .i_fail_hop_write     (fail_hop_write),
      .o_fail_next_hop      (o_fail_next_hop),
      .i_commit_point       (commit_point),
      .i_commit_apply       (commit_apply),
      .i_query              (query),
      .o_query_state        (query_state),
      .o_query_route_enabled(o_query_route_enabled),
      .o_root_epoch         (root_epoch)
  );

  mnt_status_t mnt_status[LANES];
  ecc_report_t report[LANES];
  logic [LANES-1:0] result_push;
  result_t result[LANES];
  route_result_t route[LANES];
  meter_result_t meter[LANES];
  meter_req_t meter_req[LANES];
  meter_class_t meter_class[LANES];
  meter_rsp_t meter_rsp[LANES];
  result_events_t events[LANES];
  stats_event_t stats[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    sk_keyline u_keyline (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_line      (line3[lane]),
        .i_root_epoch(root_epoch),
        .o_line      (line[lane]),
        .o_drain     (lane_drain[lane])
    );

    // tree stubs: the key carries each tree's answer, and the descriptor sampled
    // at the root gates the hit and moves the action index
    descriptor_t  desc_delay_r[MAX_TREES] [STUB_DELAY];
    tree_result_t tree_result [MAX_TREES];

    always_ff @(posedge i_clk) begin
      for (int tree = 0; tree < MAX_TREES; tree++) begin
        desc_delay_r[tree][0] <= root_desc[lane][tree];
        for (int stage = 1; stage < STUB_DELAY; stage++) begin
          desc_delay_r[tree][stage] <= desc_delay_r[tree][stage-1];
        end
      end
    end

    always_comb begin
      for (int tree = 0; tree < MAX_TREES; tree++) begin
        logic [2*ADDR_W-1:0] addresses;
        logic [CONTROL_W-1:0] control;
        descriptor_t desc;
        addresses = {line[lane][STAGE_MERGE].key.dst_addr, line[lane][STAGE_MERGE].key.src_addr};
        control = addresses[tree*CONTROL_W+:CONTROL_W];
        desc = desc_delay_r[tree][STUB_DELAY-1];
        tree_result[tree] = '0;
        if (line[lane][STAGE_MERGE].valid && desc.valid) begin
          tree_result[tree].action_index = control[15:0] ^ desc.pointer.address;
          tree_result[tree].rule_id = control[30:16];
          tree_result[tree].prio = control[46:31];
          tree_result[tree].hit = control[47];
          tree_result[tree].uncorrectable = control[48];
        end
      end
    end

    // spill stub
    spill_result_t spill_result;

    always_comb begin
      key_t key;
      key = line[lane][STAGE_MERGE].key;
      spill_result = '0;
      spill_result.hit = line[lane][STAGE_MERGE].valid && !line[lane][STAGE_MERGE].bad_key &&
          key.tcp_flags[0];
      spill_result.prio = key.src_port;
      spill_result.rule_id = key.dst_port[RULE_ID_W-1:0];
      spill_result.action = action_t'({key.vlan, key.protocol, key.ingress_port, key.tcp_flags[1]});
    end

    // meter stub: the key's DSCP field carries the answer at the result stage,
    // with drop only on red as the meter gives it
    always_comb begin
      logic [5:0] dscp;
      dscp = line[lane][STAGE_RESULT].key.dscp;
      meter_rsp[lane] = '0;
      if (line[lane][STAGE_RESULT].valid) begin
        meter_rsp[lane].color = (dscp[1:0] == 2'd3) ? COLOR_RED : color_e'(dscp[1:0]);
        meter_rsp[lane].drop = dscp[2] && meter_rsp[lane].color == COLOR_RED;
        meter_rsp[lane].uncorrectable = &dscp[5:3];
      end
    end

    sk_merge #(
        .TREES(TREES),
        .RULES(RULES),
        .LANE (lane)
    ) u_merge (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_line        (line[lane]),
        .i_tree_result (tree_result),
        .i_spill_result(spill_result),
        .i_mnt_cmd     (mnt_cmd_t'(i_mnt_cmd)),
        .o_mnt_status  (mnt_status[lane]),
        .o_report      (report[lane]),
        .o_init_done   (mem_init_done[lane]),
        .o_meter_req   (meter_req[lane]),
        .o_meter_class (meter_class[lane]),
        .i_meter_rsp   (meter_rsp[lane]),
        .o_push        (result_push[lane]),
        .o_result      (result[lane]),
        .o_route       (route[lane]),
        .o_meter       (meter[lane]),
        .o_events      (events[lane]),
        .o_stats       (stats[lane])
    );
  end

  if (LANES == 1) begin : g_drain_one
    assign drain = lane_drain[0];
  end else begin : g_drain_join
    assign drain = drain_join(lane_drain[0], lane_drain[1]);
  end

  sk_resq #(
      .LANES(LANES)
  ) u_resq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (|result_push),
      .i_keep      (result_push),
      .i_result    (result),
      .i_route     (route),
      .i_meter     (meter),
      .o_res_tvalid(o_res_tvalid),
      .i_res_tready(i_res_tready),
      .o_res_tdata (o_res_tdata),
      .o_res_tuser (o_res_tuser),
      .o_res_tkeep (o_res_tkeep),
      .o_pop       (result_pop)
  );

  // flat outputs for the testbench
  always_comb begin
    o_default_staged = default_staged;
    o_fail_action = fail_action;
    o_route_select_staged_ipv4_table = route_select_staged.ipv4_table;
    o_route_select_staged_ipv4_enable = route_select_staged.ipv4_enable;
    o_route_select_staged_ipv6_table = route_select_staged.ipv6_table;
    o_route_select_staged_ipv6_enable = route_select_staged.ipv6_enable;
    for (int tree = 0; tree < MAX_TREES; tree++) begin
      o_query_armed[tree] = query_state[tree].armed;
      o_query_shadow_valid[tree] = query_state[tree].shadow_valid;
      o_query_active_valid[tree] = query_state[tree].active_valid;
    end
    o_drain_busy = drain.busy;
    o_drain_oldest = drain.oldest_epoch;
    o_drain_root_epoch = drain.root_epoch;
    o_mem_init_done = &mem_init_done;
    for (int lane = 0; lane < LANES; lane++) begin
      o_mnt_status[lane*$bits(mnt_status_t)+:$bits(mnt_status_t)] = mnt_status[lane];
      o_report_valid[lane] = report[lane].valid;
      o_report_uncorrectable[lane] = report[lane].uncorrectable;
      o_report_row[lane*ROW_W+:ROW_W] = report[lane].row;
      o_report_mem_id[lane*MEM_ID_W+:MEM_ID_W] = report[lane].mem_id;
      o_events_result[lane] = events[lane].result;
      o_events_hit[lane] = events[lane].hit;
      o_events_spill_hit[lane] = events[lane].spill_hit;
      o_events_miss[lane] = events[lane].miss;
      o_events_uncorrectable[lane] = events[lane].uncorrectable;
      o_events_bad_key[lane] = events[lane].bad_key;
      o_events_route_hit[lane] = events[lane].route_hit;
      o_events_route_miss[lane] = events[lane].route_miss;
      o_events_green[lane] = events[lane].green;
      o_events_yellow[lane] = events[lane].yellow;
      o_events_red[lane] = events[lane].red;
      o_stats_valid[lane] = stats[lane].valid;
      o_stats_rule_id[lane*RULE_ID_W+:RULE_ID_W] = stats[lane].rule_id;
      o_stats_frame_length[lane*16+:16] = stats[lane].frame_length;
      o_meter_req_valid[lane] = meter_req[lane].valid;
      // the request's fields are known only with its valid bit
      o_meter_req_rule_id[lane*RULE_ID_W+:RULE_ID_W] =
          meter_req[lane].valid ? meter_req[lane].rule_id : '0;
      o_meter_req_frame_length[lane*FRAME_W+:FRAME_W] =
          meter_req[lane].valid ? meter_req[lane].frame_length : '0;
      o_meter_metered[lane] = meter_class[lane].metered;
      o_meter_rate_class[lane*RATE_CLASS_W+:RATE_CLASS_W] = meter_class[lane].rate_class;
    end
  end

endmodule
