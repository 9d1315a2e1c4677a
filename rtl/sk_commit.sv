module sk_commit
  import sk_pkg::*;
#(
    parameter int PROFILES = 16,
    parameter int TREES = 4,
    parameter int REGIONS = 32,
    parameter int ROUTE_TABLES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input commit_req_t i_commit_req,
    output commit_query_t o_query,
    input desc_state_t i_query_state[MAX_TREES],
    input logic i_query_route_enabled,

    input region_state_e i_state[TREES][REGIONS],
    output logic [REGION_W-1:0] o_query_region[TREES],
    input logic [TREES-1:0] i_query_pending,
    output logic o_evaluate,

    output logic [TREES-1:0] o_activate,
    output logic [TREES-1:0][REGIONS-1:0] o_activate_select,
    output logic [TREES-1:0] o_retire,
    output logic [TREES-1:0][REGIONS-1:0] o_retire_select,

    output commit_rsp_t o_commit_rsp,
    output commit_evt_t o_commit_point,
    output commit_evt_t o_commit_apply,
    output logic [EPOCH_W-1:0] o_epoch
);

  localparam logic [MAX_TREES-1:0] TREE_BITS = MAX_TREES'((1 << TREES) - 1);
  localparam logic [MAX_TREES-1:0] LAST_TREE_BIT = MAX_TREES'(1 << (TREES - 1));

  commit_req_t request_r;
  commit_req_t evaluate_r;
  logic bad_profile_r;
  logic bad_mask_r;
  logic bad_table_r;
  logic [MAX_TREES-1:0] check_mask_r;
  desc_state_t query_r[TREES];
  // The regions named by each tree are decoded as the descriptor states are
  // sampled, so the evaluation and the region table select a region's state
  // and pending bit from flops rather than through a decode of the region number.
  logic [TREES-1:0][REGIONS-1:0] shadow_select_r;
  logic [TREES-1:0][REGIONS-1:0] active_select_r;
  logic route_enabled_r;
  commit_rsp_t response_r;
  commit_evt_t point_r;
  commit_evt_t apply_r;
  logic [EPOCH_W-1:0] epoch_r;
  logic busy;

  commit_code_e code;
  logic success;

  // descriptor states of the profile or route table, sampled one cycle after the request
  assign o_query = '{
          route: request_r.route,
          route_table: request_r.route_table,
          profile: request_r.profile
      };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_r <= '0;
      evaluate_r <= '0;
      bad_profile_r <= 1'b0;
      bad_mask_r <= 1'b0;
      bad_table_r <= 1'b0;
      check_mask_r <= '0;
      for (int t = 0; t < TREES; t++) begin
        query_r[t] <= '0;
        shadow_select_r[t] <= REGIONS'(1);
        active_select_r[t] <= REGIONS'(1);
      end
      route_enabled_r <= 1'b0;
    end else begin
      request_r <= i_commit_req;
      evaluate_r <= request_r;
      bad_profile_r <= {1'b0, request_r.profile} >= (PROFILE_W + 1)'(PROFILES);
      bad_mask_r <= !request_r.route && ((request_r.tree_mask & ~TREE_BITS) != '0 ||
          (request_r.tree_mask == '0 && !request_r.spill));
      bad_table_r <= request_r.route &&
          {1'b0, request_r.route_table} >= (ROUTE_TABLE_W + 1)'(ROUTE_TABLES);
      // a route commit is checked as a tree of the last pipeline
      check_mask_r <= request_r.route ? LAST_TREE_BIT : request_r.tree_mask;
      for (int t = 0; t < TREES; t++) begin
        query_r[t] <= i_query_state[t];
        for (int r = 0; r < REGIONS; r++) begin
          shadow_select_r[t][r] <= i_query_state[t].shadow_region == REGION_W'(r);
          active_select_r[t][r] <= i_query_state[t].active_region == REGION_W'(r);
        end
      end
      route_enabled_r <= i_query_route_enabled;
    end
  end

  // evaluation against the region table of this cycle
  always_comb begin
    logic not_armed;
    logic region_busy;
    logic kept;
    logic pending;
    logic conflict;
    not_armed = 1'b0;
    region_busy = 1'b0;
    kept = 1'b0;
    pending = 1'b0;
    for (int t = 0; t < TREES; t++) begin
      if (check_mask_r[t]) begin
        if (!query_r[t].armed) begin
          not_armed = 1'b1;
        end
        if (query_r[t].shadow_valid) begin
          if ({1'b0, query_r[t].shadow_region} >= (REGION_W + 1)'(REGIONS)) begin
            region_busy = 1'b1;
          end
          // the tree's own current region may be named again and stays active
          kept = query_r[t].active_valid && query_r[t].active_region == query_r[t].shadow_region;
          for (int r = 0; r < REGIONS; r++) begin
            if (shadow_select_r[t][r] && i_state[t][r] != REGION_FREE && !kept) begin
              region_busy = 1'b1;
            end
          end
          if (i_query_pending[t]) begin
            pending = 1'b1;
          end
        end
      end
    end

    // a routing profile may not keep a valid descriptor in the last pipeline
    conflict = !evaluate_r.route && route_enabled_r && (check_mask_r[TREES-1] ?
        query_r[TREES-1].shadow_valid : query_r[TREES-1].active_valid);

    if (bad_table_r) begin
      code = COMMIT_BAD_TABLE;
    end else if (bad_profile_r) begin
      code = COMMIT_BAD_PROFILE;
    end else if (bad_mask_r) begin
      code = COMMIT_BAD_MASK;
    end else if (not_armed) begin
      code = COMMIT_NOT_ARMED;
    end else if (region_busy) begin
      code = COMMIT_REGION_BUSY;
    end else if (pending) begin
      code = COMMIT_ROWS_PENDING;
    end else if (conflict) begin
      code = COMMIT_ROUTE_CONFLICT;
    end else begin
      code = COMMIT_OK;
    end
    success = evaluate_r.valid && code == COMMIT_OK;
  end

  assign o_evaluate = evaluate_r.valid;

  always_comb begin
    for (int t = 0; t < TREES; t++) begin
      o_query_region[t] = query_r[t].shadow_region;
    end
  end

  always_comb begin
    for (int t = 0; t < TREES; t++) begin
      o_activate[t] = success && check_mask_r[t] && query_r[t].shadow_valid;
      o_activate_select[t] = shadow_select_r[t];
      o_retire[t] = success && check_mask_r[t] && query_r[t].active_valid;
      o_retire_select[t] = active_select_r[t];
    end
  end

  // commit point in the cycle after the evaluation, apply one cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      response_r <= '0;
      point_r <= '0;
      apply_r <= '0;
      epoch_r <= '0;
    end else begin
      response_r.valid <= evaluate_r.valid;
      response_r.code <= code;
      point_r.valid <= success;
      point_r.route <= evaluate_r.route;
      point_r.route_table <= evaluate_r.route_table;
      point_r.profile <= evaluate_r.profile;
      point_r.tree_mask <= evaluate_r.tree_mask;
      point_r.spill <= evaluate_r.spill;
      point_r.epoch <= epoch_r + EPOCH_W'(1);
      apply_r <= point_r;
      if (success) begin
        epoch_r <= epoch_r + EPOCH_W'(1);
      end
    end
  end

  assign o_commit_rsp = response_r;
  assign o_commit_point = point_r;
  assign o_commit_apply = apply_r;
  assign o_epoch = epoch_r;
  assign busy = request_r.valid || evaluate_r.valid || response_r.valid || apply_r.valid;

  logic unused_query;
  always_comb begin
    unused_query = 1'b0;
    for (int t = TREES; t < MAX_TREES; t++) begin
      unused_query = unused_query ^ (^i_query_state[t]);
    end
  end

`ifndef SYNTHESIS
  a_one_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_req.valid |-> !busy);

  a_point_with_ok :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      point_r.valid |-> response_r.valid && response_r.code == COMMIT_OK);

  a_response_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && response_r.valid |=> !response_r.valid);

  // a route commit carries no profile, mask or spill flag, so only its table acts on it
  a_route_request_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_req.valid && i_commit_req.route |->
      i_commit_req.profile == '0 && i_commit_req.tree_mask == '0 && !i_commit_req.spill);

  a_route_last_pipeline :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      evaluate_r.valid && evaluate_r.route |->
      ((o_activate | o_retire) & TREES'((1 << (TREES - 1)) - 1)) == '0);

  logic [TREES-1:0][REGIONS-1:0] shadow_decode;
  logic [TREES-1:0][REGIONS-1:0] active_decode;

  always_comb begin
    for (int t = 0; t < TREES; t++) begin
      for (int r = 0; r < REGIONS; r++) begin
        shadow_decode[t][r] = query_r[t].shadow_region == REGION_W'(r);
        active_decode[t][r] = query_r[t].active_region == REGION_W'(r);
      end
    end
  end

  // a descriptor never written may hold unknown regions, so the selects are
  // compared only where an evaluation reads them
  for (genvar t = 0; t < TREES; t++) begin : g_assert_select
    a_shadow_select :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        evaluate_r.valid && check_mask_r[t] && query_r[t].armed && query_r[t].shadow_valid |->
        shadow_select_r[t] == shadow_decode[t]);

    a_active_select :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        evaluate_r.valid && check_mask_r[t] && query_r[t].armed && query_r[t].active_valid |->
        active_select_r[t] == active_decode[t]);
  end

  a_route_codes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      evaluate_r.valid |-> evaluate_r.route ?
      !(code inside {COMMIT_BAD_PROFILE, COMMIT_BAD_MASK, COMMIT_ROUTE_CONFLICT}) :
      code != COMMIT_BAD_TABLE);
`endif

endmodule
