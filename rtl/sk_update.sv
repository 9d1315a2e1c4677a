module sk_update
  import sk_pkg::*;
#(
    parameter int PROFILES = 16,
    parameter int TREES = 4,
    parameter int LEAF_SIZE = 8,
    parameter int RULES = 32768,
    parameter int REGIONS = 2 * PROFILES,
    parameter int ROUTE_TABLES = 4,
    parameter int LANES = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [IMG_ID_W-1:0] i_img_awid,
    input logic [IMG_ADDR_W-1:0] i_img_awaddr,
    input logic [7:0] i_img_awlen,
    input logic [2:0] i_img_awsize,
    input logic [1:0] i_img_awburst,
    input logic i_img_awlock,
    input logic [3:0] i_img_awcache,
    input logic [2:0] i_img_awprot,
    input logic [3:0] i_img_awqos,
    input logic i_img_awvalid,
    output logic o_img_awready,

    input logic [IMG_DATA_W-1:0] i_img_wdata,
    input logic [IMG_DATA_W/8-1:0] i_img_wstrb,
    input logic i_img_wlast,
    input logic i_img_wvalid,
    output logic o_img_wready,

    output logic [IMG_ID_W-1:0] o_img_bid,
    output logic [1:0] o_img_bresp,
    output logic o_img_bvalid,
    input logic i_img_bready,

    input logic [IMG_ID_W-1:0] i_img_arid,
    input logic [IMG_ADDR_W-1:0] i_img_araddr,
    input logic [7:0] i_img_arlen,
    input logic [2:0] i_img_arsize,
    input logic [1:0] i_img_arburst,
    input logic i_img_arlock,
    input logic [3:0] i_img_arcache,
    input logic [2:0] i_img_arprot,
    input logic [3:0] i_img_arqos,
    input logic i_img_arvalid,
    output logic o_img_arready,

    output logic [IMG_ID_W-1:0] o_img_rid,
    output logic [IMG_DATA_W-1:0] o_img_rdata,
    output logic [1:0] o_img_rresp,
    output logic o_img_rlast,
    output logic o_img_rvalid,
    input logic i_img_rready,

    input logic i_init_done,

    output mnt_cmd_t o_mnt_cmd,
    input mnt_joined_t i_mnt_status[MNT_MEMS],
    input scrub_cmd_t i_scrub_cmd,
    output logic o_scrub_ready,
    input inj_arm_t i_inj_arm,
    output logic o_inj_taken,

    input commit_req_t i_commit_req,
    output commit_rsp_t o_commit_rsp,
    output commit_evt_t o_commit_point,
    output commit_evt_t o_commit_apply,
    output commit_query_t o_query,
    input desc_state_t i_query_state[MAX_TREES],
    input logic i_query_route_enabled,

    input bounds_write_t i_bounds_write,
    output logic o_bounds_done,
    output logic o_bounds_ok,

    input logic [TREE_W-1:0] i_region_pipeline,
    input logic [REGION_W-1:0] i_region_index,
    input mem_e i_region_mem,
    output bounds_t o_region_bounds,
    output region_state_e o_region_state,
    output logic [15:0] o_region_pending,

    input drain_t i_drain,

    output logic o_image_error,
    output logic o_idle,
    output logic [EPOCH_W-1:0] o_epoch
);

  region_state_e state[TREES][REGIONS];
  logic [TREES-1:0][REGIONS-1:0] pending;
  logic [REGION_W-1:0] query_region[TREES];
  logic [TREES-1:0] query_pending;

  logic [TREE_W-1:0] lookup_pipeline;
  logic [REGION_W-1:0] lookup_region;
  mem_e lookup_mem;
  bounds_t lookup_bounds;
  logic lookup_valid;

  logic commit_evaluate;
  logic [TREES-1:0] activate;
  logic [TREES-1:0][REGIONS-1:0] activate_select;
  logic [TREES-1:0] retire;
  logic [TREES-1:0][REGIONS-1:0] retire_select;

  img_row_t row;
  logic row_ready;
  logic [3:0] landed_count[BURSTS];
  logic write_idle;
  logic head_busy;

  sk_img_write #(
      .TREES(TREES),
      .LEAF_SIZE(LEAF_SIZE),
      .REGIONS(REGIONS)
  ) u_img_write (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_init_done(i_init_done),
      .i_img_awid(i_img_awid),
      .i_img_awaddr(i_img_awaddr),
      .i_img_awlen(i_img_awlen),
      .i_img_awsize(i_img_awsize),
      .i_img_awburst(i_img_awburst),
      .i_img_awlock(i_img_awlock),
      .i_img_awcache(i_img_awcache),
      .i_img_awprot(i_img_awprot),
      .i_img_awqos(i_img_awqos),
      .i_img_awvalid(i_img_awvalid),
      .o_img_awready(o_img_awready),
      .i_img_wdata(i_img_wdata),
      .i_img_wstrb(i_img_wstrb),
      .i_img_wlast(i_img_wlast),
      .i_img_wvalid(i_img_wvalid),
      .o_img_wready(o_img_wready),
      .o_img_bid(o_img_bid),
      .o_img_bresp(o_img_bresp),
      .o_img_bvalid(o_img_bvalid),
      .i_img_bready(i_img_bready),
      .i_img_arid(i_img_arid),
      .i_img_araddr(i_img_araddr),
      .i_img_arlen(i_img_arlen),
      .i_img_arsize(i_img_arsize),
      .i_img_arburst(i_img_arburst),
      .i_img_arlock(i_img_arlock),
      .i_img_arcache(i_img_arcache),
      .i_img_arprot(i_img_arprot),
      .i_img_arqos(i_img_arqos),
      .i_img_arvalid(i_img_arvalid),
      .o_img_arready(o_img_arready),
      .o_img_rid(o_img_rid),
      .o_img_rdata(o_img_rdata),
      .o_img_rresp(o_img_rresp),
      .o_img_rlast(o_img_rlast),
      .o_img_rvalid(o_img_rvalid),
      .i_img_rready(i_img_rready),
      .i_state(state),
      .o_lookup_pipeline(lookup_pipeline),
      .o_lookup_region(lookup_region),
      .o_lookup_mem(lookup_mem),
      .i_lookup_bounds(lookup_bounds),
      .i_lookup_valid(lookup_valid),
      .i_commit_evaluate(commit_evaluate),
      .o_pending(pending),
      .i_query_region(query_region),
      .i_query_select(activate_select),
      .o_query_pending(query_pending),
      .o_row(row),
      .i_row_ready(row_ready),
      .i_landed_count(landed_count),
      .i_region_pipeline(i_region_pipeline),
      .i_region_index(i_region_index),
      .o_region_pending(o_region_pending),
      .o_image_error(o_image_error),
      .o_idle(write_idle)
  );

  sk_region_table #(
      .TREES(TREES),
      .LEAF_SIZE(LEAF_SIZE),
      .RULES(RULES),
      .REGIONS(REGIONS)
  ) u_region_table (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .o_state(state),
      .i_lookup_pipeline(lookup_pipeline),
      .i_lookup_region(lookup_region),
      .i_lookup_mem(lookup_mem),
      .o_lookup_bounds(lookup_bounds),
      .o_lookup_valid(lookup_valid),
      .i_bounds_write(i_bounds_write),
      .i_pending(pending),
      .o_bounds_done(o_bounds_done),
      .o_bounds_ok(o_bounds_ok),
      .i_activate(activate),
      .i_activate_select(activate_select),
      .i_retire(retire),
      .i_retire_select(retire_select),
      .i_commit_apply(o_commit_apply),
      .i_drain(i_drain),
      .i_region_pipeline(i_region_pipeline),
      .i_region_index(i_region_index),
      .i_region_mem(i_region_mem),
      .o_region_bounds(o_region_bounds),
      .o_region_state(o_region_state)
  );

  sk_commit #(
      .PROFILES(PROFILES),
      .TREES(TREES),
      .REGIONS(REGIONS),
      .ROUTE_TABLES(ROUTE_TABLES)
  ) u_commit (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_commit_req(i_commit_req),
      .o_query(o_query),
      .i_query_state(i_query_state),
      .i_query_route_enabled(i_query_route_enabled),
      .i_state(state),
      .o_query_region(query_region),
      .i_query_pending(query_pending),
      .o_evaluate(commit_evaluate),
      .o_activate(activate),
      .o_activate_select(activate_select),
      .o_retire(retire),
      .o_retire_select(retire_select),
      .o_commit_rsp(o_commit_rsp),
      .o_commit_point(o_commit_point),
      .o_commit_apply(o_commit_apply),
      .o_epoch(o_epoch)
  );

  sk_mnt_head #(
      .TREES(TREES),
      .LEAF_SIZE(LEAF_SIZE),
      .LANES(LANES)
  ) u_mnt_head (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_row(row),
      .o_row_ready(row_ready),
      .i_scrub_cmd(i_scrub_cmd),
      .o_scrub_ready(o_scrub_ready),
      .i_inj_arm(i_inj_arm),
      .o_inj_taken(o_inj_taken),
      .o_mnt_cmd(o_mnt_cmd),
      .i_mnt_status(i_mnt_status),
      .o_landed_count(landed_count),
      .o_busy(head_busy)
  );

  // rows on the bus or in a memory's slot keep the engine busy
  assign o_idle = write_idle && !head_busy;

`ifndef SYNTHESIS
  a_commit_response_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_commit_req.valid |-> ##[1:6] o_commit_rsp.valid);

  a_apply_follows_point :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_commit_point.valid |=> o_commit_apply.valid && o_commit_apply.epoch == o_epoch);

  a_bounds_done_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_bounds_write.valid |-> ##[1:4] o_bounds_done);

  a_no_ready_before_init :
  assert property (@(posedge i_clk) !i_init_done |-> !o_img_awready && !o_img_arready);
`endif

endmodule
