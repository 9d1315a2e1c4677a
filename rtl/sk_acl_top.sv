module sk_acl_top
  import sk_pkg::*;
#(
    parameter int PROFILES = 16,
    parameter int TREES = 4,
    parameter int LEAF_SIZE = 8,
    parameter int RULES = 32768,
    parameter int SPILL = 64,
    parameter int REGIONS = 2 * PROFILES,
    parameter int ROUTE_TABLES = 4,
    parameter int LANES = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                        i_key_tvalid,
    output logic                        o_key_tready,
    input  logic [     LANES*KEY_W-1:0] i_key_tdata,
    input  logic [LANES*KEY_KEEP_W-1:0] i_key_tkeep,

    output logic                        o_res_tvalid,
    input  logic                        i_res_tready,
    output logic [     LANES*RES_W-1:0] o_res_tdata,
    output logic [   LANES*TUSER_W-1:0] o_res_tuser,
    output logic [LANES*RES_KEEP_W-1:0] o_res_tkeep,

    input  logic [  IMG_ID_W-1:0] i_img_awid,
    input  logic [IMG_ADDR_W-1:0] i_img_awaddr,
    input  logic [           7:0] i_img_awlen,
    input  logic [           2:0] i_img_awsize,
    input  logic [           1:0] i_img_awburst,
    input  logic                  i_img_awlock,
    input  logic [           3:0] i_img_awcache,
    input  logic [           2:0] i_img_awprot,
    input  logic [           3:0] i_img_awqos,
    input  logic                  i_img_awvalid,
    output logic                  o_img_awready,

    input  logic [  IMG_DATA_W-1:0] i_img_wdata,
    input  logic [IMG_DATA_W/8-1:0] i_img_wstrb,
    input  logic                    i_img_wlast,
    input  logic                    i_img_wvalid,
    output logic                    o_img_wready,

    output logic [IMG_ID_W-1:0] o_img_bid,
    output logic [         1:0] o_img_bresp,
    output logic                o_img_bvalid,
    input  logic                i_img_bready,

    input  logic [  IMG_ID_W-1:0] i_img_arid,
    input  logic [IMG_ADDR_W-1:0] i_img_araddr,
    input  logic [           7:0] i_img_arlen,
    input  logic [           2:0] i_img_arsize,
    input  logic [           1:0] i_img_arburst,
    input  logic                  i_img_arlock,
    input  logic [           3:0] i_img_arcache,
    input  logic [           2:0] i_img_arprot,
    input  logic [           3:0] i_img_arqos,
    input  logic                  i_img_arvalid,
    output logic                  o_img_arready,

    output logic [  IMG_ID_W-1:0] o_img_rid,
    output logic [IMG_DATA_W-1:0] o_img_rdata,
    output logic [           1:0] o_img_rresp,
    output logic                  o_img_rlast,
    output logic                  o_img_rvalid,
    input  logic                  i_img_rready,

    input  logic [CSR_ADDR_W-1:0] i_csr_awaddr,
    input  logic [           2:0] i_csr_awprot,
    input  logic                  i_csr_awvalid,
    output logic                  o_csr_awready,

    input  logic [31:0] i_csr_wdata,
    input  logic [ 3:0] i_csr_wstrb,
    input  logic        i_csr_wvalid,
    output logic        o_csr_wready,

    output logic [1:0] o_csr_bresp,
    output logic       o_csr_bvalid,
    input  logic       i_csr_bready,

    input  logic [CSR_ADDR_W-1:0] i_csr_araddr,
    input  logic [           2:0] i_csr_arprot,
    input  logic                  i_csr_arvalid,
    output logic                  o_csr_arready,

    output logic [31:0] o_csr_rdata,
    output logic [ 1:0] o_csr_rresp,
    output logic        o_csr_rvalid,
    input  logic        i_csr_rready,

    output logic o_irq
);

  localparam int LOST_W = $clog2(ecc_reports(LANES) + 1);
  localparam int METER_BANKS = meter_banks(LANES);

  // memory initialization
  logic [LANES-1:0] lane_init_done;
  logic stats_init_done;
  logic meter_init_done;
  logic init_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) init_done_r <= 1'b0;
    else init_done_r <= (&lane_init_done) && stats_init_done && meter_init_done;
  end

  // key front end
  lane_key_t lane_key[LANES];
  logic [KEY_COUNT_W-1:0] keys_accepted;
  line_t lane_line2[LANES];
  line_t lane_line3[LANES];
  descriptor_t lane_desc[LANES][MAX_TREES];
  logic lane_next_cut0[LANES][MAX_TREES];
  drain_t lane_drain[LANES];
  drain_t drain;
  logic [EPOCH_W-1:0] root_epoch;
  logic result_pop;

  desc_write_t desc_write;
  default_write_t default_write;
  logic [PROFILE_W-1:0] default_select;
  action_t default_staged;
  fail_write_t fail_write;
  action_t fail_action;
  route_select_write_t route_select_write;
  route_select_t route_select_staged;
  next_hop_write_t next_hop_write;
  logic [NEXT_HOP_W-1:0] next_hop_staged;
  fail_hop_write_t fail_hop_write;
  logic [NEXT_HOP_W-1:0] fail_next_hop;
  commit_evt_t commit_point;
  commit_evt_t commit_apply;
  commit_query_t query;
  desc_state_t query_state[MAX_TREES];
  logic query_route_enabled;

  sk_ingress #(
      .LANES(LANES)
  ) u_ingress (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_key_tvalid   (i_key_tvalid),
      .o_key_tready   (o_key_tready),
      .i_key_tdata    (i_key_tdata),
      .i_key_tkeep    (i_key_tkeep),
      .i_init_done    (init_done_r),
      .i_res_pop      (result_pop),
      .o_key          (lane_key),
      .o_keys_accepted(keys_accepted)
  );

  sk_root #(
      .PROFILES    (PROFILES),
      .TREES       (TREES),
      .ROUTE_TABLES(ROUTE_TABLES),
      .LANES       (LANES)
  ) u_root (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_line               (lane_line2),
      .o_line               (lane_line3),
      .o_desc               (lane_desc),
      .o_next_cut0          (lane_next_cut0),
      .i_desc_write         (desc_write),
      .i_default_write      (default_write),
      .i_default_select     (default_select),
      .o_default_staged     (default_staged),
      .i_fail_write         (fail_write),
      .o_fail_action        (fail_action),
      .i_route_select_write (route_select_write),
      .i_next_hop_write     (next_hop_write),
      .i_fail_hop_write     (fail_hop_write),
      .o_route_select_staged(route_select_staged),
      .o_next_hop_staged    (next_hop_staged),
      .o_fail_next_hop      (fail_next_hop),
      .i_commit_point       (commit_point),
      .i_commit_apply       (commit_apply),
      .i_query              (query),
      .o_query_state        (query_state),
      .o_query_route_enabled(query_route_enabled),
      .o_root_epoch         (root_epoch)
  );

  // maintenance network
  mnt_cmd_t mnt_cmd;
  mnt_status_t lane_status[LANES][MNT_MEMS];
  scrub_cmd_t scrub_cmd;
  logic scrub_ready;
  inj_arm_t inj_arm;
  logic inj_taken;

  // lookup lanes
  spill_result_t lane_spill_result[LANES];
  ecc_report_t lane_report[LANES][MAX_TREES][TREE_MEMS];
  ecc_report_t lane_action_report[LANES];
  meter_req_t lane_meter_req[LANES];
  meter_class_t lane_meter_class[LANES];
  meter_rsp_t lane_meter_rsp[LANES];
  logic [LANES-1:0] lane_push;
  result_t lane_result[LANES];
  route_result_t lane_route[LANES];
  meter_result_t lane_meter[LANES];
  result_events_t lane_events[LANES];
  stats_event_t lane_stats[LANES];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    sk_lane #(
        .PROFILES   (PROFILES),
        .TREES      (TREES),
        .LEAF_SIZE  (LEAF_SIZE),
        .RULES      (RULES),
        .LANE       (lane),
        .IMAGE_DEPTH(mnt_image_depth(LANES))
    ) u_lane (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_key          (lane_key[lane]),
        .o_line         (lane_line2[lane]),
        .i_root_line    (lane_line3[lane]),
        .i_desc         (lane_desc[lane]),
        .i_next_cut0    (lane_next_cut0[lane]),
        .i_root_epoch   (root_epoch),
        .o_drain        (lane_drain[lane]),
        .i_spill_result (lane_spill_result[lane]),
        .i_mnt_cmd      (mnt_cmd),
        .o_mnt_status   (lane_status[lane]),
        .o_report       (lane_report[lane]),
        .o_action_report(lane_action_report[lane]),
        .o_init_done    (lane_init_done[lane]),
        .o_meter_req    (lane_meter_req[lane]),
        .o_meter_class  (lane_meter_class[lane]),
        .i_meter_rsp    (lane_meter_rsp[lane]),
        .o_push         (lane_push[lane]),
        .o_result       (lane_result[lane]),
        .o_route        (lane_route[lane]),
        .o_meter        (lane_meter[lane]),
        .o_events       (lane_events[lane]),
        .o_stats        (lane_stats[lane])
    );
  end

  // status of every memory's copies, joined
  mnt_joined_t mnt_joined[MNT_MEMS];

  sk_mnt_join #(
      .LANES(LANES)
  ) u_mnt_join (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_status(lane_status),
      .o_status(mnt_joined)
  );

  // the drain of a beat is the oldest key of either lane
  if (LANES == 1) begin : g_drain_one
    assign drain = lane_drain[0];
  end else begin : g_drain_join
    assign drain = drain_join(lane_drain[0], lane_drain[1]);
  end

  // spill bank
  spill_load_t spill_load;
  logic spill_load_ok;
  spill_disarm_t spill_disarm;
  logic [SPILL_INDEX_W-1:0] spill_select;
  logic [31:0] spill_state;

  sk_spill #(
      .PROFILES(PROFILES),
      .SPILL   (SPILL),
      .LANES   (LANES)
  ) u_spill (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_line        (lane_line3),
      .o_result      (lane_spill_result),
      .i_load        (spill_load),
      .o_load_ok     (spill_load_ok),
      .i_disarm      (spill_disarm),
      .i_commit_point(commit_point),
      .i_commit_apply(commit_apply),
      .i_drain       (drain),
      .i_select      (spill_select),
      .o_state       (spill_state)
  );

  // result queue
  logic result_push;

  assign result_push = |lane_push;

  sk_resq #(
      .LANES(LANES)
  ) u_resq (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push      (result_push),
      .i_keep      (lane_push),
      .i_result    (lane_result),
      .i_route     (lane_route),
      .i_meter     (lane_meter),
      .o_res_tvalid(o_res_tvalid),
      .i_res_tready(i_res_tready),
      .o_res_tdata (o_res_tdata),
      .o_res_tuser (o_res_tuser),
      .o_res_tkeep (o_res_tkeep),
      .o_pop       (result_pop)
  );

  // image port, regions and commits
  commit_req_t commit_req;
  commit_rsp_t commit_rsp;
  bounds_write_t bounds_write;
  logic bounds_done;
  logic bounds_ok;
  logic [TREE_W-1:0] region_pipeline;
  logic [REGION_W-1:0] region_index;
  mem_e region_mem;
  bounds_t region_bounds;
  region_state_e region_state;
  logic [15:0] region_pending;
  logic image_error;
  logic update_idle;
  logic [EPOCH_W-1:0] epoch;

  sk_update #(
      .PROFILES    (PROFILES),
      .TREES       (TREES),
      .LEAF_SIZE   (LEAF_SIZE),
      .RULES       (RULES),
      .REGIONS     (REGIONS),
      .ROUTE_TABLES(ROUTE_TABLES),
      .LANES       (LANES)
  ) u_update (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_img_awid           (i_img_awid),
      .i_img_awaddr         (i_img_awaddr),
      .i_img_awlen          (i_img_awlen),
      .i_img_awsize         (i_img_awsize),
      .i_img_awburst        (i_img_awburst),
      .i_img_awlock         (i_img_awlock),
      .i_img_awcache        (i_img_awcache),
      .i_img_awprot         (i_img_awprot),
      .i_img_awqos          (i_img_awqos),
      .i_img_awvalid        (i_img_awvalid),
      .o_img_awready        (o_img_awready),
      .i_img_wdata          (i_img_wdata),
      .i_img_wstrb          (i_img_wstrb),
      .i_img_wlast          (i_img_wlast),
      .i_img_wvalid         (i_img_wvalid),
      .o_img_wready         (o_img_wready),
      .o_img_bid            (o_img_bid),
      .o_img_bresp          (o_img_bresp),
      .o_img_bvalid         (o_img_bvalid),
      .i_img_bready         (i_img_bready),
      .i_img_arid           (i_img_arid),
      .i_img_araddr         (i_img_araddr),
      .i_img_arlen          (i_img_arlen),
      .i_img_arsize         (i_img_arsize),
      .i_img_arburst        (i_img_arburst),
      .i_img_arlock         (i_img_arlock),
      .i_img_arcache        (i_img_arcache),
      .i_img_arprot         (i_img_arprot),
      .i_img_arqos          (i_img_arqos),
      .i_img_arvalid        (i_img_arvalid),
      .o_img_arready        (o_img_arready),
      .o_img_rid            (o_img_rid),
      .o_img_rdata          (o_img_rdata),
      .o_img_rresp          (o_img_rresp),
      .o_img_rlast          (o_img_rlast),
      .o_img_rvalid         (o_img_rvalid),
      .i_img_rready         (i_img_rready),
      .i_init_done          (init_done_r),
      .o_mnt_cmd            (mnt_cmd),
      .i_mnt_status         (mnt_joined),
      .i_scrub_cmd          (scrub_cmd),
      .o_scrub_ready        (scrub_ready),
      .i_inj_arm            (inj_arm),
      .o_inj_taken          (inj_taken),
      .i_commit_req         (commit_req),
      .o_commit_rsp         (commit_rsp),
      .o_commit_point       (commit_point),
      .o_commit_apply       (commit_apply),
      .o_query              (query),
      .i_query_state        (query_state),
      .i_query_route_enabled(query_route_enabled),
      .i_bounds_write       (bounds_write),
      .o_bounds_done        (bounds_done),
      .o_bounds_ok          (bounds_ok),
      .i_region_pipeline    (region_pipeline),
      .i_region_index       (region_index),
      .i_region_mem         (region_mem),
      .o_region_bounds      (region_bounds),
      .o_region_state       (region_state),
      .o_region_pending     (region_pending),
      .i_drain              (drain),
      .o_image_error        (image_error),
      .o_idle               (update_idle),
      .o_epoch              (epoch)
  );

  // meters, one unit for every lane
  meter_profile_t meter_profiles[METER_PROFILES];
  logic meter_apply;
  logic meter_apply_ready;
  logic [METER_W-1:0] meter_peak_clock[METER_PROFILES];
  logic [METER_W-1:0] meter_commit_clock[METER_PROFILES];
  meter_cmd_t meter_cmd;
  logic meter_cmd_ready;
  meter_cmd_rsp_t meter_cmd_rsp;
  logic meter_sweep_enable;
  logic [31:0] meter_sweep_passes;
  logic meter_inj_taken;
  meter_report_t meter_report[METER_BANKS];

  sk_meter #(
      .RULES(RULES),
      .LANES(LANES)
  ) u_meter (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_init_done   (meter_init_done),
      .i_req         (lane_meter_req),
      .i_class       (lane_meter_class),
      .o_rsp         (lane_meter_rsp),
      .i_profiles    (meter_profiles),
      .i_apply       (meter_apply),
      .o_apply_ready (meter_apply_ready),
      .o_peak_clock  (meter_peak_clock),
      .o_commit_clock(meter_commit_clock),
      .i_cmd         (meter_cmd),
      .o_cmd_ready   (meter_cmd_ready),
      .o_cmd_rsp     (meter_cmd_rsp),
      .i_sweep_enable(meter_sweep_enable),
      .o_sweep_passes(meter_sweep_passes),
      .i_inj_arm     (inj_arm),
      .o_inj_taken   (meter_inj_taken),
      .o_report      (meter_report)
  );

  // ecc supervisor
  logic scrub_enable;
  logic [15:0] scrub_interval;
  logic [31:0] scrub_passes;
  logic inject;
  logic inject_arm;
  logic [MEM_ID_W-1:0] inject_mem_id;
  logic [LANE_W-1:0] inject_lane;
  logic inject_two;
  logic [INJ_POS_W-1:0] inject_pos0;
  logic [INJ_POS_W-1:0] inject_pos1;
  logic inject_armed;
  logic corrected;
  logic corr_last_valid;
  logic [MEM_ID_W-1:0] corr_last_mem_id;
  logic [ROW_W-1:0] corr_last_row;
  logic [LANE_W-1:0] corr_last_lane;
  logic ue_pop;
  logic ue_head_valid;
  logic ue_head_scrub;
  logic [MEM_ID_W-1:0] ue_head_mem_id;
  logic [ROW_W-1:0] ue_head_row;
  logic [LANE_W-1:0] ue_head_lane;
  logic [3:0] ue_count;
  logic [15:0] ue_lost;
  logic uncorrectable;
  logic log_overflow;
  logic lost_report;
  logic [LOST_W-1:0] lost_count;

  sk_ecc #(
      .TREES    (TREES),
      .LEAF_SIZE(LEAF_SIZE),
      .RULES    (RULES),
      .LANES    (LANES)
  ) u_ecc (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_report          (lane_report),
      .i_action_report   (lane_action_report),
      .i_meter_report    (meter_report),
      .i_mnt_status      (mnt_joined),
      .o_scrub_cmd       (scrub_cmd),
      .i_scrub_ready     (scrub_ready),
      .o_inj_arm         (inj_arm),
      .i_inj_taken       (inj_taken),
      .i_meter_inj_taken (meter_inj_taken),
      .i_scrub_enable    (scrub_enable),
      .i_scrub_interval  (scrub_interval),
      .o_scrub_passes    (scrub_passes),
      .i_inject          (inject),
      .i_inject_arm      (inject_arm),
      .i_inject_mem_id   (inject_mem_id),
      .i_inject_lane     (inject_lane),
      .i_inject_two      (inject_two),
      .i_inject_pos0     (inject_pos0),
      .i_inject_pos1     (inject_pos1),
      .o_inject_armed    (inject_armed),
      .o_corrected       (corrected),
      .o_corr_last_valid (corr_last_valid),
      .o_corr_last_mem_id(corr_last_mem_id),
      .o_corr_last_row   (corr_last_row),
      .o_corr_last_lane  (corr_last_lane),
      .i_ue_pop          (ue_pop),
      .o_ue_head_valid   (ue_head_valid),
      .o_ue_head_scrub   (ue_head_scrub),
      .o_ue_head_mem_id  (ue_head_mem_id),
      .o_ue_head_row     (ue_head_row),
      .o_ue_head_lane    (ue_head_lane),
      .o_ue_count        (ue_count),
      .o_ue_lost         (ue_lost),
      .o_uncorrectable   (uncorrectable),
      .o_log_overflow    (log_overflow),
      .o_lost_report     (lost_report),
      .o_lost_count      (lost_count)
  );

  // statistics
  logic snap;
  logic [RULE_ID_W-1:0] snap_rule;
  logic snap_busy;
  logic snap_valid;
  logic [31:0] snap_packets;
  logic [39:0] snap_bytes;
  logic [1:0] snap_flags;
  logic stats_saturated;

  sk_stats #(
      .RULES(RULES),
      .LANES(LANES)
  ) u_stats (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_init_done   (stats_init_done),
      .i_stats       (lane_stats),
      .i_snap        (snap),
      .i_snap_rule   (snap_rule),
      .o_snap_busy   (snap_busy),
      .o_snap_valid  (snap_valid),
      .o_snap_packets(snap_packets),
      .o_snap_bytes  (snap_bytes),
      .o_snap_flags  (snap_flags),
      .o_saturated   (stats_saturated)
  );

  // control registers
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
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_csr_awaddr         (i_csr_awaddr),
      .i_csr_awprot         (i_csr_awprot),
      .i_csr_awvalid        (i_csr_awvalid),
      .o_csr_awready        (o_csr_awready),
      .i_csr_wdata          (i_csr_wdata),
      .i_csr_wstrb          (i_csr_wstrb),
      .i_csr_wvalid         (i_csr_wvalid),
      .o_csr_wready         (o_csr_wready),
      .o_csr_bresp          (o_csr_bresp),
      .o_csr_bvalid         (o_csr_bvalid),
      .i_csr_bready         (i_csr_bready),
      .i_csr_araddr         (i_csr_araddr),
      .i_csr_arprot         (i_csr_arprot),
      .i_csr_arvalid        (i_csr_arvalid),
      .o_csr_arready        (o_csr_arready),
      .o_csr_rdata          (o_csr_rdata),
      .o_csr_rresp          (o_csr_rresp),
      .o_csr_rvalid         (o_csr_rvalid),
      .i_csr_rready         (i_csr_rready),
      .o_desc_write         (desc_write),
      .o_default_write      (default_write),
      .o_default_select     (default_select),
      .i_default_staged     (default_staged),
      .o_fail_write         (fail_write),
      .i_fail_action        (fail_action),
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
      .o_region_mem         (region_mem),
      .i_region_bounds      (region_bounds),
      .i_region_state       (region_state),
      .i_region_pending     (region_pending),
      .o_spill_load         (spill_load),
      .i_spill_load_ok      (spill_load_ok),
      .o_spill_disarm       (spill_disarm),
      .o_spill_select       (spill_select),
      .i_spill_state        (spill_state),
      .i_init_done          (init_done_r),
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
      .o_irq                (o_irq),
      .o_meter_cmd          (meter_cmd),
      .i_meter_cmd_ready    (meter_cmd_ready),
      .i_meter_cmd_rsp      (meter_cmd_rsp),
      .o_meter_profiles     (meter_profiles),
      .o_meter_apply        (meter_apply),
      .i_meter_apply_ready  (meter_apply_ready),
      .i_meter_peak_clock   (meter_peak_clock),
      .i_meter_commit_clock (meter_commit_clock),
      .o_meter_sweep_enable (meter_sweep_enable),
      .i_meter_sweep_passes (meter_sweep_passes)
  );

  if (LANES < 1 || LANES > MAX_LANES) begin : g_lanes_check
    $error("LANES is %0d, outside 1 to %0d", LANES, MAX_LANES);
  end

`ifndef SYNTHESIS
  logic key_handshake;
  logic [LATENCY-2:0] handshake_history_r;

  // a beat with every lane empty gives no result
  assign key_handshake = i_key_tvalid && o_key_tready && (|i_key_tkeep);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) handshake_history_r <= '0;
    else handshake_history_r <= {handshake_history_r[LATENCY-3:0], key_handshake};
  end

  // every accepted beat with a key is pushed exactly LATENCY - 1 cycles later
  a_push_matches_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      result_push == handshake_history_r[LATENCY-2]);

  a_ready_low_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !(o_key_tready || o_img_awready ||
      o_img_wready || o_img_arready || o_csr_awready || o_csr_wready || o_csr_arready));

  a_key_port_closed_during_init :
  assert property (@(posedge i_clk) !init_done_r |-> !o_key_tready);

  a_lost_report_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lost_report == (lost_count != '0));
  // both keys of a beat sample one version, and the joined drain covers both lanes
  if (LANES == 2) begin : g_lane_checks
    a_lanes_one_version :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        lane_line3[0].valid && lane_line3[1].valid |->
        lane_line3[0].epoch == lane_line3[1].epoch &&
        lane_line3[0].fail_action == lane_line3[1].fail_action &&
        lane_line3[0].fail_next_hop == lane_line3[1].fail_next_hop);

    a_drain_busy_joined :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        drain.busy == (lane_drain[0].busy || lane_drain[1].busy));

    a_drain_oldest_joined :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        lane_drain[0].busy || lane_drain[1].busy |->
        (lane_drain[0].busy && drain.oldest_epoch == lane_drain[0].oldest_epoch ||
         lane_drain[1].busy && drain.oldest_epoch == lane_drain[1].oldest_epoch) &&
        !(lane_drain[0].busy && epoch_older(
        lane_drain[0].oldest_epoch, drain.oldest_epoch
    )) && !(lane_drain[1].busy && epoch_older(
        lane_drain[1].oldest_epoch, drain.oldest_epoch
    )));
  end

  a_keys_within_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(keys_accepted) <= LANES);

`endif

endmodule
