module sk_reclaim_fv
  import sk_pkg::*;
#(
    parameter int PROFILES = 2,
    parameter int REGIONS  = 3,
    parameter int LANES    = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [LANES-1:0] i_key_valid,
    input logic [LANES-1:0] i_key_bad,
    input logic [LANES*PROFILE_W-1:0] i_key_profile,

    input logic i_desc_write,
    input logic [PROFILE_W-1:0] i_desc_profile,
    input logic [REGION_W-1:0] i_desc_region,
    input logic i_desc_present,

    input logic i_commit,
    input logic [PROFILE_W-1:0] i_commit_profile,
    input logic [MAX_TREES-1:0] i_commit_mask,
    input logic i_commit_spill,

    input logic [REGIONS-1:0] i_pending,

    output logic [REGIONS-1:0][1:0] o_state,
    output logic o_commit_done,
    output logic [3:0] o_commit_code,
    output logic o_commit_point
);

  localparam int TREES = 1;
  localparam int RULES = 1024;
  localparam int LEAF_SIZE = 4;
  localparam int FIRST_HELD = STAGE_ROOT + 1;
  localparam int LAST_HELD = STAGE_LAST_READ;
  localparam int COMMIT_BUSY = 4;
  localparam int COUNT_W = 6;

  // keys of a beat at the root stage
  line_t line2[LANES];
  line_t line3[LANES];
  line_t line[LANES][LATENCY];
  descriptor_t root_desc[LANES][MAX_TREES];
  drain_t lane_drain[LANES];
  drain_t drain;
  logic [EPOCH_W-1:0] root_epoch;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      line2[lane] = '0;
      line2[lane].valid = i_key_valid[lane];
      line2[lane].bad_key = i_key_bad[lane];
      line2[lane].key.profile = i_key_profile[lane*PROFILE_W+:PROFILE_W];
    end
  end

  // control commands as the control slave issues them
  desc_write_t desc_write;
  commit_req_t commit_req;
  commit_evt_t commit_point;
  commit_evt_t commit_apply;
  commit_rsp_t commit_rsp;
  commit_query_t query;
  desc_state_t query_state[MAX_TREES];
  logic query_route_enabled;
  action_t default_staged;
  action_t fail_action;

  always_comb begin
    desc_write = '0;
    desc_write.valid = i_desc_write;
    desc_write.profile = i_desc_profile;
    desc_write.descriptor.region = i_desc_region;
    desc_write.descriptor.valid = i_desc_present;
    commit_req = '0;
    commit_req.valid = i_commit;
    commit_req.profile = i_commit_profile;
    commit_req.tree_mask = i_commit_mask;
    commit_req.spill = i_commit_spill;
  end

  sk_root #(
      .PROFILES    (PROFILES),
      .TREES       (TREES),
      .ROUTE_TABLES(1),
      .LANES       (LANES)
  ) u_root (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_line               (line2),
      .o_line               (line3),
      .o_desc               (root_desc),
      .i_desc_write         (desc_write),
      .i_default_write      ('0),
      .i_default_select     ('0),
      .o_default_staged     (default_staged),
      .i_route_select_write ('0),
      .i_next_hop_write     ('0),
      .o_route_select_staged(),
      .o_next_hop_staged    (),
      .i_fail_write         ('0),
      .o_fail_action        (fail_action),
      .i_fail_hop_write     ('0),
      .o_fail_next_hop      (),
      .i_commit_point       (commit_point),
      .i_commit_apply       (commit_apply),
      .i_query              (query),
      .o_query_state        (query_state),
      .o_query_route_enabled(query_route_enabled),
      .o_root_epoch         (root_epoch)
  );

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    sk_keyline u_keyline (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_line      (line3[lane]),
        .i_root_epoch(root_epoch),
        .o_line      (line[lane]),
        .o_drain     (lane_drain[lane])
    );
  end

  // the drain of a beat, as the top joins it
  if (LANES == 1) begin : g_drain_one
    assign drain = lane_drain[0];
  end else begin : g_drain_join
    assign drain = drain_join(lane_drain[0], lane_drain[1]);
  end

  // region table and commit engine, wired as in the update unit
  region_state_e state[TREES][REGIONS];
  logic [TREES-1:0][REGIONS-1:0] pending;
  logic commit_evaluate;
  logic [TREES-1:0] activate;
  logic [TREES-1:0][REGIONS-1:0] activate_select;
  logic [TREES-1:0] retire;
  logic [TREES-1:0][REGIONS-1:0] retire_select;
  bounds_t lookup_bounds;
  logic lookup_valid;
  logic bounds_done;
  logic bounds_ok;
  bounds_t region_bounds;
  region_state_e region_state;
  logic [EPOCH_W-1:0] commit_epoch;

  logic [REGION_W-1:0] query_region[TREES];
  logic [TREES-1:0] query_pending;

  assign pending[0] = i_pending;

  // the pending bit of the region that the commit names, as the image port gives it
  always_comb begin
    for (int t = 0; t < TREES; t++) begin
      query_pending[t] = 1'b0;
      for (int r = 0; r < REGIONS; r++) begin
        if (query_region[t] == REGION_W'(r) && pending[t][r]) query_pending[t] = 1'b1;
      end
    end
  end

  sk_region_table #(
      .TREES    (TREES),
      .LEAF_SIZE(LEAF_SIZE),
      .RULES    (RULES),
      .REGIONS  (REGIONS)
  ) u_region_table (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .o_state          (state),
      .i_lookup_pipeline('0),
      .i_lookup_region  ('0),
      .i_lookup_mem     (MEM_CUT0),
      .o_lookup_bounds  (lookup_bounds),
      .o_lookup_valid   (lookup_valid),
      .i_bounds_write   ('0),
      .i_pending        (pending),
      .o_bounds_done    (bounds_done),
      .o_bounds_ok      (bounds_ok),
      .i_activate       (activate),
      .i_activate_select(activate_select),
      .i_retire         (retire),
      .i_retire_select  (retire_select),
      .i_commit_apply   (commit_apply),
      .i_drain          (drain),
      .i_region_pipeline('0),
      .i_region_index   ('0),
      .i_region_mem     (MEM_CUT0),
      .o_region_bounds  (region_bounds),
      .o_region_state   (region_state)
  );

  sk_commit #(
      .PROFILES    (PROFILES),
      .TREES       (TREES),
      .REGIONS     (REGIONS),
      .ROUTE_TABLES(1)
  ) u_commit (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_commit_req         (commit_req),
      .o_query              (query),
      .i_query_state        (query_state),
      .i_query_route_enabled(query_route_enabled),
      .i_state              (state),
      .o_query_region       (query_region),
      .i_query_pending      (query_pending),
      .o_evaluate           (commit_evaluate),
      .o_activate           (activate),
      .o_activate_select    (activate_select),
      .o_retire             (retire),
      .o_retire_select      (retire_select),
      .o_commit_rsp         (commit_rsp),
      .o_commit_point       (commit_point),
      .o_commit_apply       (commit_apply),
      .o_epoch              (commit_epoch)
  );

  always_comb begin
    for (int r = 0; r < REGIONS; r++) o_state[r] = state[0][r];
  end

  assign o_commit_done  = commit_rsp.valid;
  assign o_commit_code  = commit_rsp.code;
  assign o_commit_point = commit_point.valid;

  // regions held by keys from stage 3 to the last memory read, in each lane
  logic [LAST_HELD:FIRST_HELD] held[LANES];
  logic [REGION_W-1:0] held_region[LANES][FIRST_HELD:LAST_HELD];
  logic [LAST_HELD:FIRST_HELD+1] held_r[LANES];
  logic [REGION_W-1:0] held_region_r[LANES][FIRST_HELD+1:LAST_HELD];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (!i_rst_n) held_r[lane] <= '0;
      else held_r[lane] <= held[lane][LAST_HELD-1:FIRST_HELD];
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int stage = FIRST_HELD + 1; stage <= LAST_HELD; stage++) begin
        held_region_r[lane][stage] <= held_region[lane][stage-1];
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      held[lane][FIRST_HELD] = root_desc[lane][0].valid;
      held_region[lane][FIRST_HELD] = root_desc[lane][0].region;
      for (int stage = FIRST_HELD + 1; stage <= LAST_HELD; stage++) begin
        held[lane][stage] = held_r[lane][stage];
        held_region[lane][stage] = held_region_r[lane][stage];
      end
    end
  end

  // the descriptor each profile's keys sample at the root stage
  logic [PROFILES-1:0] visible;
  logic [REGION_W-1:0] visible_region[PROFILES];

  always_comb begin
    for (int profile = 0; profile < PROFILES; profile++) begin
      visible[profile] = u_root.visible_desc[profile][0].valid;
      visible_region[profile] = u_root.visible_desc[profile][0].region;
    end
  end

  // held or visible regions found FREE, and held regions out of range
  logic [LAST_HELD:FIRST_HELD] held_free[LANES];
  logic [LAST_HELD:FIRST_HELD] held_range[LANES];
  logic [PROFILES-1:0] visible_free;
  logic [LANES-1:0] lane_held_free;
  logic [LANES-1:0] lane_held_range;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int stage = FIRST_HELD; stage <= LAST_HELD; stage++) begin
        held_free[lane][stage]  = 1'b0;
        held_range[lane][stage] = !held[lane][stage];
        for (int r = 0; r < REGIONS; r++) begin
          if (held[lane][stage] && held_region[lane][stage] == REGION_W'(r)) begin
            held_range[lane][stage] = 1'b1;
            held_free[lane][stage]  = state[0][r] == REGION_FREE;
          end
        end
      end
      lane_held_free[lane]  = held_free[lane] != '0;
      lane_held_range[lane] = &held_range[lane];
    end
    for (int profile = 0; profile < PROFILES; profile++) begin
      visible_free[profile] = 1'b0;
      for (int r = 0; r < REGIONS; r++) begin
        if (visible[profile] && visible_region[profile] == REGION_W'(r) &&
            state[0][r] == REGION_FREE) begin
          visible_free[profile] = 1'b1;
        end
      end
    end
  end

  // cycles each region has spent retired and not yet free
  logic [COUNT_W-1:0] drain_count_r[REGIONS];
  logic [REGIONS-1:0] retired;
  logic [REGIONS-1:0] late;

  always_comb begin
    for (int r = 0; r < REGIONS; r++) begin
      retired[r] = state[0][r] == REGION_RETIRING || state[0][r] == REGION_DRAINING;
      late[r] = retired[r] && drain_count_r[r] >= COUNT_W'(LATENCY);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int r = 0; r < REGIONS; r++) begin
      if (!i_rst_n || !retired[r]) drain_count_r[r] <= '0;
      else if (drain_count_r[r] != '1) drain_count_r[r] <= drain_count_r[r] + 1'b1;
    end
  end

  // commands keep the spacing of the control slave
  logic [COMMIT_BUSY-1:0] commit_recent_r;
  logic command_early;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) commit_recent_r <= '0;
    else commit_recent_r <= {commit_recent_r[COMMIT_BUSY-2:0], i_commit};
  end

  assign command_early = i_commit && i_desc_write ||
      (i_commit || i_desc_write) && commit_recent_r != '0;

  // epoch each stage would carry, kept for every stage whether it holds a key
  logic [EPOCH_W-1:0] stage_epoch_r[FIRST_HELD:LAST_HELD];

  always_ff @(posedge i_clk) begin
    for (int stage = FIRST_HELD; stage <= LAST_HELD; stage++) begin
      if (!i_rst_n) stage_epoch_r[stage] <= '0;
      else if (stage == FIRST_HELD) stage_epoch_r[stage] <= root_epoch;
      else stage_epoch_r[stage] <= stage_epoch_r[stage-1];
    end
  end

  // key lines: valid keys of every lane carry their stage epoch, which falls by at
  // most one a stage
  logic [LAST_HELD:FIRST_HELD] line_ok[LANES];
  logic [LANES-1:0] lane_line_ok;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int stage = FIRST_HELD; stage <= LAST_HELD; stage++) begin
        line_ok[lane][stage] = (!held[lane][stage] || line[lane][stage].valid) &&
            (!line[lane][stage].valid || line[lane][stage].epoch == stage_epoch_r[stage]);
        if (stage == FIRST_HELD) begin
          line_ok[lane][stage] &= root_epoch - stage_epoch_r[stage] <= EPOCH_W'(1);
        end else begin
          line_ok[lane][stage] &= stage_epoch_r[stage-1] - stage_epoch_r[stage] <= EPOCH_W'(1);
        end
      end
      lane_line_ok[lane] = &line_ok[lane];
    end
  end

  // commit engine: one request in flight, epochs one ahead until the apply
  logic commit_ok;

  assign commit_ok = (commit_recent_r & (commit_recent_r - 1'b1)) == '0 &&
      u_commit.request_r.valid == commit_recent_r[0] &&
      u_commit.evaluate_r.valid == commit_recent_r[1] &&
      commit_rsp.valid == commit_recent_r[2] &&
      (!commit_point.valid || commit_recent_r[2] && commit_point.epoch == commit_epoch) &&
      (!commit_apply.valid || commit_recent_r[3] && commit_apply.epoch == commit_epoch) &&
      commit_epoch == root_epoch + EPOCH_W'(commit_point.valid || commit_apply.valid);

  // region table: retiring only between the commit point and the apply, draining
  // regions record an epoch the root has reached and that the first count stages carry
  logic [REGIONS-1:0] region_ok;
  logic [EPOCH_W-1:0] table_epoch[REGIONS];

  always_comb begin
    for (int r = 0; r < REGIONS; r++) begin
      table_epoch[r] = u_region_table.epoch_r[0][r];
      unique case (state[0][r])
        REGION_RETIRING: begin
          region_ok[r] = drain_count_r[r] == '0 && commit_point.valid ||
              drain_count_r[r] == COUNT_W'(1) && commit_apply.valid;
        end
        REGION_DRAINING: begin
          region_ok[r] = drain_count_r[r] >= COUNT_W'(2) &&
              drain_count_r[r] <= COUNT_W'(LAST_HELD) &&
              root_epoch - table_epoch[r] <= EPOCH_W'(drain_count_r[r] - COUNT_W'(2));
          for (int stage = FIRST_HELD; stage <= LAST_HELD; stage++) begin
            if (COUNT_W'(stage) <= drain_count_r[r] && epoch_older(
                    stage_epoch_r[stage], table_epoch[r]
                )) begin
              region_ok[r] = 1'b0;
            end
          end
        end
        default: region_ok[r] = 1'b1;
      endcase
    end
  end

  // keys that hold a draining region are older than its recorded epoch
  logic [LAST_HELD:FIRST_HELD] held_ok[LANES];
  logic [LANES-1:0] lane_held_ok;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int stage = FIRST_HELD; stage <= LAST_HELD; stage++) begin
        held_ok[lane][stage] = 1'b1;
        for (int r = 0; r < REGIONS; r++) begin
          if (held[lane][stage] && held_region[lane][stage] == REGION_W'(r) &&
              state[0][r] == REGION_DRAINING &&
              !epoch_older(
                  stage_epoch_r[stage], table_epoch[r]
              )) begin
            held_ok[lane][stage] = 1'b0;
          end
        end
      end
      lane_held_ok[lane] = &held_ok[lane];
    end
  end

  // descriptor banks: the current and root-visible ones name live regions of
  // their own, and a commit in flight matches the banks it was evaluated from
  logic [PROFILES-1:0] arch_valid;
  logic [PROFILES-1:0] shadow_valid;
  logic [REGION_W-1:0] arch_region[PROFILES];
  logic [REGION_W-1:0] shadow_region[PROFILES];
  logic [PROFILES-1:0] point_here;
  logic [PROFILES-1:0] apply_here;
  region_state_e arch_state[PROFILES];
  region_state_e shadow_state[PROFILES];
  region_state_e visible_state[PROFILES];
  logic [PROFILES-1:0] arch_range;
  logic [PROFILES-1:0] shadow_range;
  logic [PROFILES-1:0] visible_range;
  logic [PROFILES-1:0] profile_ok;
  logic unique_ok;
  logic query_ok;

  always_comb begin
    for (int profile = 0; profile < PROFILES; profile++) begin
      arch_valid[profile] = u_root.u_tree_bank.valid_r[profile*TREES][
          u_root.u_tree_bank.arch_select_r[profile*TREES]];
      arch_region[profile] = u_root.u_tree_bank.desc_r[profile*TREES][
          u_root.u_tree_bank.arch_select_r[profile*TREES]].region;
      shadow_valid[profile] = u_root.u_tree_bank.valid_r[profile*TREES][
          !u_root.u_tree_bank.arch_select_r[profile*TREES]];
      shadow_region[profile] = u_root.u_tree_bank.desc_r[profile*TREES][
          !u_root.u_tree_bank.arch_select_r[profile*TREES]].region;
      point_here[profile] = commit_point.valid && commit_point.tree_mask[0] &&
          commit_point.profile == PROFILE_W'(profile);
      apply_here[profile] = commit_apply.valid && commit_apply.tree_mask[0] &&
          commit_apply.profile == PROFILE_W'(profile);

      arch_state[profile] = REGION_FREE;
      shadow_state[profile] = REGION_FREE;
      visible_state[profile] = REGION_FREE;
      arch_range[profile] = 1'b0;
      shadow_range[profile] = 1'b0;
      visible_range[profile] = 1'b0;
      for (int r = 0; r < REGIONS; r++) begin
        if (arch_region[profile] == REGION_W'(r)) begin
          arch_state[profile] = state[0][r];
          arch_range[profile] = 1'b1;
        end
        if (shadow_region[profile] == REGION_W'(r)) begin
          shadow_state[profile] = state[0][r];
          shadow_range[profile] = 1'b1;
        end
        if (visible_region[profile] == REGION_W'(r)) begin
          visible_state[profile] = state[0][r];
          visible_range[profile] = 1'b1;
        end
      end

      profile_ok[profile] =
          u_root.u_tree_bank.root_select_r[profile*TREES] ==
          (u_root.u_tree_bank.arch_select_r[profile*TREES] ^ apply_here[profile]) &&
          (!arch_valid[profile] || arch_range[profile] &&
           (arch_state[profile] == REGION_ACTIVE ||
            arch_state[profile] == REGION_RETIRING && point_here[profile])) &&
          (!visible[profile] || visible_range[profile] &&
           (visible_state[profile] == REGION_ACTIVE ||
            visible_state[profile] == REGION_RETIRING)) &&
          (!point_here[profile] || !shadow_valid[profile] ||
           shadow_range[profile] && shadow_state[profile] == REGION_ACTIVE);
    end

    unique_ok = 1'b1;
    for (int profile = 0; profile < PROFILES; profile++) begin
      for (int other = 0; other < PROFILES; other++) begin
        if (other != profile) begin
          if (arch_valid[profile] && arch_valid[other] &&
              arch_region[profile] == arch_region[other]) begin
            unique_ok = 1'b0;
          end
          if (arch_valid[profile] && visible[other] &&
              arch_region[profile] == visible_region[other]) begin
            unique_ok = 1'b0;
          end
          if (visible[profile] && visible[other] &&
              visible_region[profile] == visible_region[other]) begin
            unique_ok = 1'b0;
          end
          if (point_here[profile] && shadow_valid[profile] &&
              (arch_valid[other] && shadow_region[profile] == arch_region[other] ||
               visible[other] && shadow_region[profile] == visible_region[other])) begin
            unique_ok = 1'b0;
          end
        end
      end
    end

    query_ok = 1'b1;
    if (u_commit.evaluate_r.valid) begin
      if ({1'b0, u_commit.evaluate_r.profile} >= (PROFILE_W + 1)'(PROFILES)) begin
        query_ok = !u_commit.query_r[0].shadow_valid && !u_commit.query_r[0].active_valid;
      end
      for (int profile = 0; profile < PROFILES; profile++) begin
        if (u_commit.evaluate_r.profile == PROFILE_W'(profile)) begin
          query_ok = u_commit.query_r[0].shadow_valid == shadow_valid[profile] &&
              (!shadow_valid[profile] ||
               u_commit.query_r[0].shadow_region == shadow_region[profile]) &&
              u_commit.query_r[0].active_valid == arch_valid[profile] &&
              (!arch_valid[profile] || u_commit.query_r[0].active_region == arch_region[profile]);
        end
      end
    end
  end

  a_line_order :
  assert property (@(posedge i_clk) !i_rst_n || &lane_line_ok);

  a_commit_order :
  assert property (@(posedge i_clk) !i_rst_n || commit_ok);

  a_region_epochs :
  assert property (@(posedge i_clk) !i_rst_n || &region_ok);

  a_held_older :
  assert property (@(posedge i_clk) !i_rst_n || &lane_held_ok);

  a_descriptors :
  assert property (@(posedge i_clk) !i_rst_n || &profile_ok && unique_ok && query_ok);

  // the commit's one-hot region selects follow its sampled descriptor states
  logic select_ok;

  always_comb begin
    select_ok = 1'b1;
    for (int r = 0; r < REGIONS; r++) begin
      if (u_commit.shadow_select_r[0][r] != (u_commit.query_r[0].shadow_region == REGION_W'(r)) ||
          u_commit.active_select_r[0][r] != (u_commit.query_r[0].active_region == REGION_W'(r)))
      begin
        select_ok = 1'b0;
      end
    end
  end

  a_commit_selects :
  assert property (@(posedge i_clk) !i_rst_n || select_ok);

  // route commits and route selects are tied off in this harness
  logic route_idle;

  always_comb begin
    route_idle = !u_commit.request_r.route && !u_commit.evaluate_r.route &&
        !u_commit.point_r.route && !u_commit.apply_r.route && !u_commit.route_enabled_r &&
        !u_commit.bad_table_r && u_commit.check_mask_r == u_commit.evaluate_r.tree_mask;
    for (int profile = 0; profile < PROFILES; profile++) begin
      if (u_root.route_staged_r[profile] != '0 || u_root.route_current_r[profile] != '0) begin
        route_idle = 1'b0;
      end
    end
  end

  a_route_idle :
  assert property (@(posedge i_clk) !i_rst_n || route_idle);

`ifdef FORMAL
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) started_r <= 1'b1;

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (i_rst_n) assume (!command_early);
  end
`endif

  // no key holds a region that is FREE
  a_held_not_free :
  assert property (@(posedge i_clk) !i_rst_n || lane_held_free == '0);

  a_visible_not_free :
  assert property (@(posedge i_clk) !i_rst_n || visible_free == '0);

  a_held_in_range :
  assert property (@(posedge i_clk) !i_rst_n || &lane_held_range);

  // a retired region is free within L cycles of the commit point
  a_reclaim_bound :
  assert property (@(posedge i_clk) !i_rst_n || late == '0);

  // a key holds a draining region, and two regions drain at once
  logic held_draining;

  always_comb begin
    held_draining = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int stage = FIRST_HELD; stage <= LAST_HELD; stage++) begin
        for (int r = 0; r < REGIONS; r++) begin
          if (held[lane][stage] && held_region[lane][stage] == REGION_W'(r) &&
              state[0][r] == REGION_DRAINING) begin
            held_draining = 1'b1;
          end
        end
      end
    end
  end

  c_held_draining :
  cover property (@(posedge i_clk) i_rst_n && held_draining);

  c_two_retired :
  cover property (@(posedge i_clk) i_rst_n && (retired & (retired - 1'b1)) != '0);

`ifndef FORMAL
  // the same rules stated per stage and per region for the simulator
  for (genvar lane = 0; lane < LANES; lane++) begin : g_held_lane
    for (genvar stage = FIRST_HELD; stage <= LAST_HELD; stage++) begin : g_held
      a_stage_not_free :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          held[lane][stage] |-> state[0][held_region[lane][stage]] != REGION_FREE);
    end
  end

  for (genvar r = 0; r < REGIONS; r++) begin : g_region
    a_free_in_time :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && state[0][r] == REGION_ACTIVE ##1 state[0][r] == REGION_RETIRING |->
        ##[1:LATENCY] state[0][r] == REGION_FREE);
  end

  a_command_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !command_early);
`endif

endmodule
