module sk_spill
  import sk_pkg::*;
#(
    parameter int PROFILES = 16,
    parameter int SPILL = 64,
    parameter int LANES = 1
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    // only the key, its valid and bad-key bits are searched
    // verilator lint_off UNUSEDSIGNAL
    input  line_t                             i_line        [LANES],
    // verilator lint_on UNUSEDSIGNAL
    output spill_result_t                     o_result      [LANES],
    input  spill_load_t                       i_load,
    output logic                              o_load_ok,
    input  spill_disarm_t                     i_disarm,
    input  commit_evt_t                       i_commit_point,
    input  commit_evt_t                       i_commit_apply,
    input  drain_t                            i_drain,
    input  logic          [SPILL_INDEX_W-1:0] i_select,
    output logic          [             31:0] o_state
);

  localparam int GROUP = 8;
  localparam int LEVELS = SPILL / GROUP;
  localparam int STAGE_DONE = STAGE_SPILL + SPILL_STAGES_PER_LEVEL * LEVELS;
  localparam int DELAY = STAGE_MERGE - STAGE_DONE;
  localparam int RANK_W = PRIO_W + RULE_ID_W;

  // register view of one entry
  localparam int STATE_SHADOW = 0;
  localparam int STATE_ACTIVE = 1;
  localparam int STATE_DRAINING = 2;
  localparam int STATE_OWNER_LSB = 8;

  if (LANES < 1 || LANES > 2) begin : g_bad_lanes
    $error("LANES must be 1 or 2");
  end

  if (SPILL < 2 * GROUP || SPILL > (1 << SPILL_INDEX_W) || SPILL % GROUP != 0) begin : g_bad_size
    $error("SPILL must be a multiple of %0d from %0d to %0d", GROUP, 2 * GROUP, 1 << SPILL_INDEX_W);
  end

  // entries
  spill_entry_t entry_r[SPILL];
  logic [PROFILE_W-1:0] owner_r[SPILL];
  logic [EPOCH_W-1:0] epoch_r[SPILL];
  logic [SPILL-1:0] shadow_r;
  logic [SPILL-1:0] active_r;
  logic [SPILL-1:0] active_next_r;
  logic [SPILL-1:0] draining_r;

  logic apply_pending_r;
  logic [SPILL-1:0] visible_active;
  logic [SPILL-1:0] visible_draining;
  logic [SPILL-1:0] load_select;
  logic [SPILL-1:0] disarm_select;
  logic [SPILL-1:0] state_select;
  logic [SPILL-1:0] owned;
  logic [SPILL-1:0] release_ready;
  logic load_write;

  always_comb begin
    for (int entry = 0; entry < SPILL; entry++) begin
      load_select[entry] = 32'(i_load.entry) == entry;
      disarm_select[entry] = 32'(i_disarm.entry) == entry;
      state_select[entry] = 32'(i_select) == entry;
      owned[entry] = owner_r[entry] == i_commit_point.profile;
      release_ready[entry] = !epoch_older(i_drain.root_epoch, epoch_r[entry]) &&
          (!i_drain.busy || !epoch_older(i_drain.oldest_epoch, epoch_r[entry]));
    end
  end

  // Loads and register reads see a commit from its commit point on, one cycle before the keys
  // do, so nothing can be loaded into an entry that the pending apply changes.
  assign visible_active = apply_pending_r ? active_next_r : active_r;
  assign visible_draining = apply_pending_r ? draining_r | (active_r & ~active_next_r) : draining_r;

  // an entry is free when neither active nor draining
  assign o_load_ok = |(load_select & ~visible_active & ~visible_draining) &&
      32'(i_load.owner) < PROFILES;
  assign load_write = i_load.valid && o_load_ok;

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < SPILL; entry++) begin
      if (load_write && load_select[entry]) entry_r[entry] <= i_load.data;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < SPILL; entry++) begin
      if (!i_rst_n) begin
        owner_r[entry] <= '0;
      end else if (load_write && load_select[entry]) begin
        owner_r[entry] <= i_load.owner;
      end
    end
  end

  // shadow bits
  logic [SPILL-1:0] shadow_nxt;

  always_comb begin
    shadow_nxt = shadow_r;
    if (i_disarm.valid) shadow_nxt = shadow_nxt & ~disarm_select;
    if (load_write) shadow_nxt = shadow_nxt | load_select;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) shadow_r <= '0;
    else shadow_r <= shadow_nxt;
  end

  // active bits: captured at the commit point, root-visible after the apply
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_next_r <= '0;
      active_r <= '0;
      apply_pending_r <= 1'b0;
    end else begin
      apply_pending_r <= i_commit_point.valid && i_commit_point.spill;

      if (i_commit_point.valid && i_commit_point.spill) begin
        active_next_r <= (shadow_r & owned) | (active_r & ~owned);
      end

      if (i_commit_apply.valid && i_commit_apply.spill) active_r <= active_next_r;
    end
  end

  // retired entries drain until every key that could hold them has passed
  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < SPILL; entry++) begin
      if (!i_rst_n) begin
        draining_r[entry] <= 1'b0;
        epoch_r[entry] <= '0;
      end else if (i_commit_apply.valid && i_commit_apply.spill && active_r[entry] &&
                   !active_next_r[entry]) begin
        draining_r[entry] <= 1'b1;
        epoch_r[entry] <= i_commit_apply.epoch;
      end else if (draining_r[entry] && release_ready[entry]) begin
        draining_r[entry] <= 1'b0;
      end
    end
  end

  // register read
  always_comb begin
    o_state = '0;
    for (int entry = 0; entry < SPILL; entry++) begin
      if (state_select[entry]) begin
        o_state[STATE_SHADOW] = shadow_r[entry];
        o_state[STATE_ACTIVE] = visible_active[entry];
        o_state[STATE_DRAINING] = visible_draining[entry];
        o_state[STATE_OWNER_LSB+:PROFILE_W] = owner_r[entry];
      end
    end
  end

  // Eligibility is taken from the active bits of the root-stage cycle, kept one cycle, and the
  // owners at stage 3. An owner changes only by a load, which needs an entry that was inactive
  // in that cycle, so the mask equals a root-stage sample without reading line[2].
  logic [SPILL-1:0] root_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) root_active_r <= '0;
    else root_active_r <= active_r;
  end

  // Rank the entries of a level against each other beside the match, so the best cycle only
  // selects. A tie goes to the lower entry. The ranks depend on the entries alone and serve
  // every lane.
  logic [RANK_W-1:0] rank[SPILL];
  logic [GROUP-1:0] ahead_r[LEVELS][GROUP];

  always_comb begin
    for (int entry = 0; entry < SPILL; entry++) begin
      rank[entry] = {entry_r[entry].rule.prio, entry_r[entry].rule.rule_id};
    end
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_rank
    localparam int BASE = GROUP * level;

    logic [GROUP-1:0] ahead[GROUP];

    always_comb begin
      for (int slot = 0; slot < GROUP; slot++) begin
        for (int other = 0; other < GROUP; other++) begin
          ahead[slot][other] = (slot < other) ? rank[BASE+slot] <= rank[BASE+other] :
              rank[BASE+slot] < rank[BASE+other];
        end
      end
    end

    always_ff @(posedge i_clk) begin
      ahead_r[level] <= ahead;
    end
  end

  // one search per lane, each carrying its own key and mask along the levels
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    localparam int CARRY = SPILL_STAGES_PER_LEVEL * (LEVELS - 1);

    logic lookup;
    key_t search_key;
    logic [SPILL-1:0] root_mask;

    assign lookup = i_line[lane].valid && !i_line[lane].bad_key;

    // drop the fields that the match ignores
    always_comb begin
      search_key = i_line[lane].key;
      search_key.reserved = '0;
      search_key.ipv4 = 1'b0;
      search_key.tag = '0;
      search_key.profile = '0;
    end

    always_comb begin
      for (int entry = 0; entry < SPILL; entry++) begin
        root_mask[entry] = lookup && root_active_r[entry] &&
            owner_r[entry] == i_line[lane].key.profile;
      end
    end

    // key carried to the stage of each level, moved only behind a lookup
    logic [CARRY:1] lookup_r;
    key_t key_r[1:CARRY];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) lookup_r <= '0;
      else lookup_r <= {lookup_r[CARRY-1:1], lookup};
    end

    always_ff @(posedge i_clk) begin
      if (lookup) key_r[1] <= search_key;
      for (int stage = 2; stage <= CARRY; stage++) begin
        if (lookup_r[stage-1]) key_r[stage] <= key_r[stage-1];
      end
    end

    // levels of eight entries, match then best
    logic [SPILL-1:0] next_mask_r[LEVELS-1];
    logic [GROUP-1:0] match_r[LEVELS];
    logic [GROUP-1:0] ahead_of_running_r[LEVELS];
    logic [SPILL-1:0] carry_mask_r[LEVELS];
    spill_result_t carry_best_r[LEVELS];
    spill_result_t level_best_r[LEVELS];

    for (genvar level = 0; level < LEVELS; level++) begin : g_level
      localparam int BASE = GROUP * level;

      key_t level_key;
      logic [GROUP-1:0] rule_match;
      logic [SPILL-1:0] level_mask;
      spill_result_t running_best;
      logic [GROUP-1:0] ahead_of_running;
      logic [GROUP-1:0] winner;
      spill_result_t group_best;
      logic group_wins;
      spill_result_t level_pick;

      for (genvar slot = 0; slot < GROUP; slot++) begin : g_match
        sk_rule_match u_match (
            .i_key  (level_key),
            .i_rule (entry_r[BASE+slot].rule),
            .o_match(rule_match[slot])
        );
      end

      // level 0 starts with no running best
      if (level == 0) begin : g_first
        assign level_key = search_key;
        assign level_mask = root_mask;
        assign running_best = '0;
        assign ahead_of_running = '0;
      end else begin : g_next
        assign level_key = key_r[SPILL_STAGES_PER_LEVEL*level];
        assign level_mask = next_mask_r[level-1];
        assign running_best = level_best_r[level-1];

        // a tie goes to the running best
        always_comb begin
          for (int slot = 0; slot < GROUP; slot++) begin
            ahead_of_running[slot] = rank[BASE+slot] < {running_best.prio, running_best.rule_id};
          end
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          match_r[level] <= '0;
          carry_mask_r[level] <= '0;
          carry_best_r[level].hit <= 1'b0;
        end else begin
          match_r[level] <= rule_match & level_mask[BASE+:GROUP];
          carry_mask_r[level] <= level_mask & ~(SPILL'({GROUP{1'b1}}) << BASE);
          carry_best_r[level].hit <= running_best.hit;
        end
      end

      always_ff @(posedge i_clk) begin
        ahead_of_running_r[level] <= ahead_of_running;
        carry_best_r[level].prio <= running_best.prio;
        carry_best_r[level].rule_id <= running_best.rule_id;
        carry_best_r[level].action <= running_best.action;
      end

      // best of the group, then against the running best
      always_comb begin
        for (int slot = 0; slot < GROUP; slot++) begin
          winner[slot] = match_r[level][slot] &&
              &(~match_r[level] | ahead_r[level][slot] | GROUP'(1 << slot));
        end

        group_best = '0;
        for (int slot = 0; slot < GROUP; slot++) begin
          if (winner[slot]) begin
            group_best.prio = group_best.prio | entry_r[BASE+slot].rule.prio;
            group_best.rule_id = group_best.rule_id | entry_r[BASE+slot].rule.rule_id;
            group_best.action = group_best.action | entry_r[BASE+slot].action;
          end
        end
        group_best.hit = |match_r[level];

        group_wins = group_best.hit &&
            (!carry_best_r[level].hit || |(winner & ahead_of_running_r[level]));
        level_pick = group_wins ? group_best : carry_best_r[level];
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) level_best_r[level].hit <= 1'b0;
        else level_best_r[level].hit <= level_pick.hit;
      end

      always_ff @(posedge i_clk) begin
        level_best_r[level].prio <= level_pick.prio;
        level_best_r[level].rule_id <= level_pick.rule_id;
        level_best_r[level].action <= level_pick.action;
      end

      if (level + 1 < LEVELS) begin : g_pass_mask
        always_ff @(posedge i_clk) begin
          if (!i_rst_n) next_mask_r[level] <= '0;
          else next_mask_r[level] <= carry_mask_r[level];
        end
      end
    end

    // hold the result until the merge stage
    spill_result_t delay_r[DELAY];

    for (genvar stage = 0; stage < DELAY; stage++) begin : g_delay
      spill_result_t previous;

      if (stage == 0) begin : g_first
        assign previous = level_best_r[LEVELS-1];
      end else begin : g_next
        assign previous = delay_r[stage-1];
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) delay_r[stage].hit <= 1'b0;
        else delay_r[stage].hit <= previous.hit;
      end

      always_ff @(posedge i_clk) begin
        delay_r[stage].prio <= previous.prio;
        delay_r[stage].rule_id <= previous.rule_id;
        delay_r[stage].action <= previous.action;
      end
    end

    assign o_result[lane] = delay_r[DELAY-1];
  end

`ifndef SYNTHESIS
  // entries some key in a search still reads
  logic [SPILL-1:0] lane_held[LANES];
  logic [SPILL-1:0] held;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    always_comb begin
      lane_held[lane] = g_lane[lane].root_mask;
      for (int level = 0; level < LEVELS - 1; level++) begin
        lane_held[lane] = lane_held[lane] | g_lane[lane].next_mask_r[level];
      end
      for (int level = 0; level < LEVELS; level++) begin
        lane_held[lane] = lane_held[lane] | g_lane[lane].carry_mask_r[level];
        lane_held[lane][GROUP*level+:GROUP] =
            lane_held[lane][GROUP*level+:GROUP] | g_lane[lane].match_r[level];
      end
    end

    // lookups from stage 3 to the merge stage
    logic [STAGE_MERGE:STAGE_SPILL+1] lookup_check_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) lookup_check_r <= '0;
      else lookup_check_r <= {lookup_check_r[STAGE_MERGE-1:STAGE_SPILL+1], g_lane[lane].lookup};
    end

    // a level searches only beside a lookup
    for (genvar level = 1; level < LEVELS; level++) begin : g_mask_check
      a_mask_with_key :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          |g_lane[lane].next_mask_r[level-1] |->
          g_lane[lane].lookup_r[SPILL_STAGES_PER_LEVEL*level]);
    end

    a_mask_eligible :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (g_lane[lane].root_mask & ~root_active_r) == '0);

    a_result_aligned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_result[lane].hit |-> lookup_check_r[STAGE_MERGE]);
  end

  always_comb begin
    held = '0;
    for (int lane = 0; lane < LANES; lane++) held = held | lane_held[lane];
  end

  a_load_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_write |-> !(|(load_select & (active_r | draining_r | held |
      (apply_pending_r ? active_next_r : '0)))));

  for (genvar entry = 0; entry < SPILL; entry++) begin : g_entry_check
    a_free_unheld :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        draining_r[entry] && release_ready[entry] |-> !held[entry]);
  end

  a_apply_follows_point :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && i_commit_apply.valid |-> $past(
      i_commit_point.valid
  ) && i_commit_apply == $past(
      i_commit_point
  ));

`endif

endmodule
