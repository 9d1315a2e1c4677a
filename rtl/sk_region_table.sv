module sk_region_table
  import sk_pkg::*;
#(
    parameter int TREES = 4,
    parameter int LEAF_SIZE = 8,
    parameter int RULES = 32768,
    parameter int REGIONS = 32
) (
    input logic i_clk,
    input logic i_rst_n,

    output region_state_e o_state[TREES][REGIONS],

    input logic [TREE_W-1:0] i_lookup_pipeline,
    input logic [REGION_W-1:0] i_lookup_region,
    input mem_e i_lookup_mem,
    output bounds_t o_lookup_bounds,
    output logic o_lookup_valid,

    input bounds_write_t i_bounds_write,
    input logic [TREES-1:0][REGIONS-1:0] i_pending,
    output logic o_bounds_done,
    output logic o_bounds_ok,

    input logic [TREES-1:0] i_activate,
    input logic [TREES-1:0][REGIONS-1:0] i_activate_select,
    input logic [TREES-1:0] i_retire,
    input logic [TREES-1:0][REGIONS-1:0] i_retire_select,
    input commit_evt_t i_commit_apply,
    input drain_t i_drain,

    input logic [TREE_W-1:0] i_region_pipeline,
    input logic [REGION_W-1:0] i_region_index,
    input mem_e i_region_mem,
    output bounds_t o_region_bounds,
    output region_state_e o_region_state
);

  localparam int LEAF_DEPTH = leaf_depth(RULES, TREES, LEAF_SIZE);
  localparam int ACTION_DEPTH = action_depth(RULES);
  localparam int LAST_W = ROW_W + 1;

  // highest row of each memory, indexed by mem_e
  localparam logic [LAST_W-1:0] LAST_ROW[REGION_RANGES] = '{
      LAST_W'(cut0_depth(RULES, TREES) - 1),
      LAST_W'(cut1_depth(RULES, TREES) - 1),
      LAST_W'(split_depth(RULES, TREES) - 1),
      LAST_W'(split_depth(RULES, TREES) - 1),
      LAST_W'(split_depth(RULES, TREES) - 1),
      LAST_W'(split_depth(RULES, TREES) - 1),
      LAST_W'(split_depth(RULES, TREES) - 1),
      LAST_W'(split_depth(RULES, TREES) - 1),
      LAST_W'(LEAF_DEPTH - 1),
      LAST_W'(ACTION_DEPTH - 1)
  };

  localparam int RANGE_W = $clog2(REGION_RANGES);

  function automatic logic range_valid(mem_e mem);
    return {1'b0, mem} <= {1'b0, MEM_ACTION};
  endfunction

  function automatic logic [RANGE_W-1:0] range_index(mem_e mem);
    return range_valid(mem) ? RANGE_W'(mem) : '0;
  endfunction

  function automatic logic pipeline_valid(logic [TREE_W-1:0] pipeline);
    return {1'b0, pipeline} < (TREE_W + 1)'(TREES);
  endfunction

  function automatic logic region_valid(logic [REGION_W-1:0] region);
    return {1'b0, region} < (REGION_W + 1)'(REGIONS);
  endfunction

  function automatic logic is_empty(bounds_t bounds);
    return bounds.first > bounds.last;
  endfunction

  function automatic logic overlaps(bounds_t a, bounds_t b);
    return !is_empty(a) && !is_empty(b) && a.first <= b.last && b.first <= a.last;
  endfunction

  // no key older than the recorded epoch is left between the root and the last read
  function automatic logic drained(logic [EPOCH_W-1:0] recorded, drain_t drain);
    return !epoch_older(drain.root_epoch, recorded) &&
        (!drain.busy || !epoch_older(drain.oldest_epoch, recorded));
  endfunction

  region_state_e state_r[TREES][REGIONS];
  region_state_e state_nxt[TREES][REGIONS];
  logic [EPOCH_W-1:0] epoch_r[TREES][REGIONS];
  logic [EPOCH_W-1:0] epoch_nxt[TREES][REGIONS];
  bounds_t bounds_r[TREES][REGIONS][REGION_RANGES];

  // region state and reclaim
  always_comb begin
    for (int p = 0; p < TREES; p++) begin
      for (int r = 0; r < REGIONS; r++) begin
        state_nxt[p][r] = state_r[p][r];
        epoch_nxt[p][r] = epoch_r[p][r];
        unique case (state_r[p][r])
          REGION_RETIRING: begin
            if (i_commit_apply.valid) begin
              state_nxt[p][r] = REGION_DRAINING;
              epoch_nxt[p][r] = i_commit_apply.epoch;
            end
          end
          REGION_DRAINING: begin
            if (drained(epoch_r[p][r], i_drain)) begin
              state_nxt[p][r] = REGION_FREE;
            end
          end
          default: ;
        endcase

        // a region named both new and retiring stays active
        if (i_retire[p] && i_retire_select[p][r]) begin
          state_nxt[p][r] = REGION_RETIRING;
        end
        if (i_activate[p] && i_activate_select[p][r]) begin
          state_nxt[p][r] = REGION_ACTIVE;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < TREES; p++) begin
      for (int r = 0; r < REGIONS; r++) begin
        if (!i_rst_n) begin
          state_r[p][r] <= REGION_FREE;
          epoch_r[p][r] <= '0;
        end else begin
          state_r[p][r] <= state_nxt[p][r];
          epoch_r[p][r] <= epoch_nxt[p][r];
        end
      end
    end
  end

  assign o_state = state_r;

  // bounds check pipeline
  bounds_write_t request_r;
  logic check_ok_r;
  bounds_write_t check_r;
  logic done_r;
  logic done_ok_r;

  mem_e view_mem;
  bounds_t view[TREES][REGIONS];
  logic request_fits;
  logic request_overlap;
  logic check_free;
  logic check_apply;

  // one memory of the whole table, shared by the check and the burst lookup
  assign view_mem = request_r.valid ? request_r.mem : i_lookup_mem;

  always_comb begin
    for (int p = 0; p < TREES; p++) begin
      for (int r = 0; r < REGIONS; r++) begin
        view[p][r] = bounds_r[p][r][range_index(view_mem)];
      end
    end
  end

  always_comb begin
    logic last_fits;
    logic in_scope;
    logic itself;
    last_fits = {1'b0, request_r.bounds.last} <= LAST_ROW[range_index(request_r.mem)];
    request_fits = pipeline_valid(request_r.pipeline) && region_valid(request_r.region) &&
        range_valid(request_r.mem) && (is_empty(request_r.bounds) || last_fits);
    request_overlap = 1'b0;
    for (int p = 0; p < TREES; p++) begin
      for (int r = 0; r < REGIONS; r++) begin
        in_scope = request_r.mem == MEM_ACTION || request_r.pipeline == TREE_W'(p);
        itself   = request_r.pipeline == TREE_W'(p) && request_r.region == REGION_W'(r);
        if (in_scope && !itself && overlaps(request_r.bounds, view[p][r])) begin
          request_overlap = 1'b1;
        end
      end
    end
  end

  // The pending map counts a burst taken in this cycle, so it arrives late.
  // Each region's bounds take their own state and pending bit, and only the
  // result flag waits for the one-of-all choice.
  logic [TREES-1:0][REGIONS-1:0] check_hit;
  logic [TREES-1:0][REGIONS-1:0] region_free;

  always_comb begin
    for (int p = 0; p < TREES; p++) begin
      for (int r = 0; r < REGIONS; r++) begin
        check_hit[p][r] = check_r.valid && check_ok_r && check_r.pipeline == TREE_W'(p) &&
            check_r.region == REGION_W'(r);
        region_free[p][r] = state_r[p][r] == REGION_FREE && !i_pending[p][r];
      end
    end
    check_free  = |(check_hit & region_free);
    check_apply = check_r.valid && check_ok_r && check_free;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_r <= '0;
      check_ok_r <= 1'b0;
      check_r <= '0;
      done_r <= 1'b0;
      done_ok_r <= 1'b0;
    end else begin
      request_r <= i_bounds_write;
      check_ok_r <= request_fits && !request_overlap;
      check_r <= request_r;
      done_r <= check_r.valid;
      done_ok_r <= check_apply;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < TREES; p++) begin
      for (int r = 0; r < REGIONS; r++) begin
        for (int m = 0; m < REGION_RANGES; m++) begin
          if (!i_rst_n) begin
            bounds_r[p][r][m] <= BOUNDS_EMPTY;
          end else if (check_hit[p][r] && region_free[p][r] && check_r.mem == mem_e'(m)) begin
            bounds_r[p][r][m] <= check_r.bounds;
          end
        end
      end
    end
  end

  assign o_bounds_done = done_r;
  assign o_bounds_ok   = done_ok_r;

  // burst lookup, refused while a bounds write holds the view or is applied. The
  // select is an and-or over one-hot hits, because a priority chain over every
  // region missed the clock on the path from the image address.
  always_comb begin
    o_lookup_bounds = '0;
    for (int p = 0; p < TREES; p++) begin
      for (int r = 0; r < REGIONS; r++) begin
        o_lookup_bounds |= view[p][r] &
            {$bits(bounds_t) {i_lookup_pipeline == TREE_W'(p) && i_lookup_region == REGION_W'(r)}};
      end
    end
  end

  assign o_lookup_valid = !request_r.valid && !check_r.valid;

  // register reads, an and-or over one-hot hits like the burst lookup
  logic [$bits(region_state_e)-1:0] read_state;

  always_comb begin
    logic read_hit;
    o_region_bounds = '0;
    read_state = '0;
    for (int p = 0; p < TREES; p++) begin
      for (int r = 0; r < REGIONS; r++) begin
        read_hit = i_region_pipeline == TREE_W'(p) && i_region_index == REGION_W'(r);
        o_region_bounds |= bounds_r[p][r][range_index(
            i_region_mem
        )] & {$bits(
            bounds_t
        ) {read_hit && range_valid(
            i_region_mem
        )}};
        read_state |= (state_r[p][r] == REGION_RETIRING ? REGION_DRAINING : state_r[p][r]) & {$bits(
            region_state_e
        ) {read_hit}};
      end
    end
  end

  assign o_region_state = region_state_e'(read_state);

  logic unused_apply;
  assign unused_apply = ^{
    i_commit_apply.route,
    i_commit_apply.route_table,
    i_commit_apply.profile,
    i_commit_apply.tree_mask,
    i_commit_apply.spill
  };

`ifndef SYNTHESIS

  // one bounds write at a time
  a_one_bounds_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bounds_write.valid |-> !request_r.valid && !check_r.valid && !done_r);

  // the bounds of at most one region load
  a_one_region_checked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(check_hit));

  for (genvar p = 0; p < TREES; p++) begin : g_assert_pipe
    for (genvar r = 0; r < REGIONS; r++) begin : g_assert_region
      // reclaim frees a region only once every key that sampled it has left
      a_drain_safe :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          state_r[p][r] == REGION_DRAINING && state_nxt[p][r] == REGION_FREE |->
          !i_drain.busy || !epoch_older(
          i_drain.oldest_epoch, epoch_r[p][r]
      ));

      a_activate_free :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_activate[p] && i_activate_select[p][r] |->
          !i_pending[p][r] && (state_r[p][r] == REGION_FREE ||
          state_r[p][r] == REGION_ACTIVE && i_retire[p] && i_retire_select[p][r]));

      a_retire_active :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_retire[p] && i_retire_select[p][r] |-> state_r[p][r] == REGION_ACTIVE);

      a_bounds_change_free :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          check_apply && check_r.pipeline == TREE_W'(p) && check_r.region == REGION_W'(r) |->
          state_r[p][r] == REGION_FREE);
    end
  end
`endif

endmodule
