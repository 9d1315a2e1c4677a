module sk_meter_loop
  import sk_pkg::*;
#(
    parameter int LANES = 1
) (
    input  logic                           i_clk,
    // bounds stage
    input  logic       [      FRAME_W-1:0] i_length      [LANES],
    input  logic       [        FRAME_W:0] i_pair_length,
    input  logic       [      METER_W-1:0] i_peak_clock  [LANES],
    input  logic       [      METER_W-1:0] i_commit_clock[LANES],
    input  logic       [METER_BURST_W-1:0] i_peak_burst  [LANES],
    input  logic       [METER_BURST_W-1:0] i_commit_burst[LANES],
    // loop stage, with the base row, the rows of slot a - 1 and a one-hot pick
    // among them, where a paired lane 1 has lane 0's rows and pick
    input  logic                           i_paired,
    input  logic       [ RATE_CLASS_W-1:0] i_class       [LANES],
    input  logic                           i_fail        [LANES],
    input  meter_row_t                     i_row         [LANES][LANES+1],
    input  logic       [          LANES:0] i_pick        [LANES],
    output color_e                         o_color       [LANES],
    output meter_row_t                     o_row         [LANES]
);

  localparam int BUCKETS = 2;
  localparam int PEAK = 0;
  localparam int COMMIT = 1;
  localparam int SOURCES = LANES + 1;

  typedef logic [METER_W-1:0] value_t;

  function automatic value_t add(value_t x, value_t y, logic carry);
    return METER_W'(prefix_add(SUM_MAX_W'(x), SUM_MAX_W'(y), carry));
  endfunction

  // x + y - z through one carry-save row
  function automatic value_t add_sub(value_t x, value_t y, value_t z);
    return add(x ^ y ^ ~z, ((x & y) | (x & ~z) | (y & ~z)) << 1, 1'b1);
  endfunction

  // x <= y modulo 2**METER_W
  function automatic logic not_after(value_t x, value_t y);
    value_t difference;
    difference = add(y, ~x, 1'b1);
    return !difference[METER_W-1];
  endfunction

  // n <= B
  function automatic logic fits(logic [METER_BURST_W-1:0] length, logic [METER_BURST_W-1:0] burst);
    logic [METER_BURST_W-1:0] inverse;
    inverse = ~length;
    return 1'(prefix_add(SUM_MAX_W'(burst), SUM_MAX_W'(inverse), 1'b1) >> METER_BURST_W);
  endfunction

  // bounds stage: everything that does not depend on the row
  value_t clock[LANES][BUCKETS];
  logic [METER_BURST_W-1:0] burst[LANES][BUCKETS];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      clock[lane][PEAK]   = i_peak_clock[lane];
      clock[lane][COMMIT] = i_commit_clock[lane];
      burst[lane][PEAK]   = i_peak_burst[lane];
      burst[lane][COMMIT] = i_commit_burst[lane];
    end
  end

  // V, n <= B, V + n, V + B - n
  value_t clock_r [LANES] [BUCKETS];
  logic   fits_r  [LANES] [BUCKETS];
  value_t plus_r  [LANES] [BUCKETS];
  value_t limit_r [LANES] [BUCKETS];
  value_t length_r[LANES];

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      length_r[lane] <= METER_W'(i_length[lane]);
      for (int bucket = 0; bucket < BUCKETS; bucket++) begin
        clock_r[lane][bucket] <= clock[lane][bucket];
        fits_r[lane][bucket] <= fits(METER_BURST_W'(i_length[lane]), burst[lane][bucket]);
        plus_r[lane][bucket] <= add(clock[lane][bucket], METER_W'(i_length[lane]), 1'b0);
        limit_r[lane][bucket] <= add_sub(
            clock[lane][bucket], METER_W'(burst[lane][bucket]), METER_W'(i_length[lane])
        );
      end
    end
  end

  function automatic color_e color_of(logic peak_pass, logic commit_pass);
    if (!peak_pass) return COLOR_RED;
    if (!commit_pass) return COLOR_YELLOW;
    return COLOR_GREEN;
  endfunction

  // lane 1 after lane 0: V - n0, V + n0 + n1, V + B - n0 - n1, n0 + n1 <= B
  value_t pair_clock_r[BUCKETS];
  value_t pair_plus_r[BUCKETS];
  value_t pair_limit_r[BUCKETS];
  logic pair_fits_r[BUCKETS];
  value_t pair_length_r;

  if (LANES > 1) begin : g_pair
    always_ff @(posedge i_clk) begin
      pair_length_r <= METER_W'(i_pair_length);
      for (int bucket = 0; bucket < BUCKETS; bucket++) begin
        pair_clock_r[bucket] <= add(clock[1][bucket], ~METER_W'(i_length[0]), 1'b1);
        pair_plus_r[bucket] <= add(clock[1][bucket], METER_W'(i_pair_length), 1'b0);
        pair_limit_r[bucket] <= add_sub(
            clock[1][bucket], METER_W'(burst[1][bucket]), METER_W'(i_pair_length)
        );
        pair_fits_r[bucket] <= fits(METER_BURST_W'(i_pair_length), burst[1][bucket]);
      end
    end
  end else begin : g_no_pair
    assign pair_length_r = '0;
    for (genvar bucket = 0; bucket < BUCKETS; bucket++) begin : g_bucket
      assign pair_clock_r[bucket] = '0;
      assign pair_plus_r[bucket]  = '0;
      assign pair_limit_r[bucket] = '0;
      assign pair_fits_r[bucket]  = 1'b0;
    end

    logic unused_pair;
    assign unused_pair = i_paired ^ (^i_pair_length);
  end

  // Every row that the loop can take is applied in parallel, and the pick
  // chooses last, so the pick does not stand in front of the adders.
  color_e source_color[SOURCES][LANES];
  meter_row_t source_row[SOURCES][LANES];

  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    logic fail[LANES];
    logic match[LANES];
    logic path[LANES][BUCKETS];
    logic pass[LANES][BUCKETS];
    logic update[LANES][BUCKETS];
    value_t finish[LANES][BUCKETS];
    value_t start[LANES][BUCKETS];
    value_t next[LANES][BUCKETS];
    value_t out[LANES][BUCKETS];

    // only the base row comes from the memory, and only it can fail
    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        fail[lane] = (source == 0) && i_fail[lane];
        match[lane] = (i_row[lane][source].rate_class == i_class[lane]);
        finish[lane][PEAK] = i_row[lane][source].peak_finish;
        finish[lane][COMMIT] = i_row[lane][source].commit_finish;
      end
    end

    // lane 0, and lane 1 on its own row
    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int bucket = 0; bucket < BUCKETS; bucket++) begin
          path[lane][bucket] = !match[lane] ||
              not_after(finish[lane][bucket], clock_r[lane][bucket]);
          pass[lane][bucket] = path[lane][bucket] ? fits_r[lane][bucket] :
              not_after(finish[lane][bucket], limit_r[lane][bucket]);
          next[lane][bucket] = path[lane][bucket] ? plus_r[lane][bucket] :
              add(finish[lane][bucket], length_r[lane], 1'b0);
          start[lane][bucket] = match[lane] ? finish[lane][bucket] : clock_r[lane][bucket];
        end
      end

      // A paired lane 1 of another class, or behind a failed lane 0, finds the
      // row full. Otherwise it starts from lane 0's finish values.
      if (LANES > 1) begin
        logic follows;
        logic update0 [BUCKETS];
        update0[PEAK] = pass[0][PEAK];
        update0[COMMIT] = pass[0][PEAK] && pass[0][COMMIT];
        follows = i_paired && (i_class[LANES-1] == i_class[0]) && !fail[0];
        for (int bucket = 0; bucket < BUCKETS; bucket++) begin
          value_t out0;
          logic   lagging;
          out0 = update0[bucket] ? next[0][bucket] : start[0][bucket];
          lagging = not_after(finish[LANES-1][bucket], pair_clock_r[bucket]);
          if (i_paired && !follows) begin
            pass[LANES-1][bucket]  = fits_r[LANES-1][bucket];
            next[LANES-1][bucket]  = plus_r[LANES-1][bucket];
            start[LANES-1][bucket] = clock_r[LANES-1][bucket];
          end else if (follows && update0[bucket] && path[0][bucket]) begin
            pass[LANES-1][bucket]  = pair_fits_r[bucket];
            next[LANES-1][bucket]  = pair_plus_r[bucket];
            start[LANES-1][bucket] = out0;
          end else if (follows && update0[bucket]) begin
            pass[LANES-1][bucket] = lagging ? fits_r[LANES-1][bucket] :
                not_after(finish[LANES-1][bucket], pair_limit_r[bucket]);
            next[LANES-1][bucket] = lagging ? plus_r[LANES-1][bucket] :
                add(finish[LANES-1][bucket], pair_length_r, 1'b0);
            start[LANES-1][bucket] = out0;
          end else if (follows) begin
            start[LANES-1][bucket] = out0;
          end
        end
      end

      for (int lane = 0; lane < LANES; lane++) begin
        update[lane][PEAK]   = pass[lane][PEAK];
        update[lane][COMMIT] = pass[lane][PEAK] && pass[lane][COMMIT];
        for (int bucket = 0; bucket < BUCKETS; bucket++) begin
          out[lane][bucket] = update[lane][bucket] ? next[lane][bucket] : start[lane][bucket];
        end
        source_color[source][lane] = color_of(pass[lane][PEAK], pass[lane][COMMIT]);
        source_row[source][lane]   = '0;
        if (!fail[lane]) begin
          source_row[source][lane].rate_class = i_class[lane];
          source_row[source][lane].peak_finish = out[lane][PEAK];
          source_row[source][lane].commit_finish = out[lane][COMMIT];
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      o_color[lane] = COLOR_GREEN;
      o_row[lane]   = '0;
      for (int source = 0; source < SOURCES; source++) begin
        if (i_pick[lane][source]) begin
          o_color[lane] = color_e'(o_color[lane] | source_color[source][lane]);
          o_row[lane]   = o_row[lane] | source_row[source][lane];
        end
      end
    end
  end

endmodule
