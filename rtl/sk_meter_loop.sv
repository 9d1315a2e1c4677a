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
    // loop stage; a paired lane 1 gets lane 0's row
    input  logic                           i_paired,
    input  logic       [ RATE_CLASS_W-1:0] i_class       [LANES],
    input  logic                           i_fail        [LANES],
    input  meter_row_t                     i_row         [LANES],
    output color_e                         o_color       [LANES],
    output meter_row_t                     o_row         [LANES]
);

  localparam int BUCKETS = 2;
  localparam int PEAK = 0;
  localparam int COMMIT = 1;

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

  // loop stage, lane 0
  logic match0;
  logic path0[BUCKETS];
  logic pass0[BUCKETS];
  logic update0[BUCKETS];
  value_t start0[BUCKETS];
  value_t next0[BUCKETS];
  value_t out0[BUCKETS];
  value_t finish0[BUCKETS];

  assign finish0[PEAK]   = i_row[0].peak_finish;
  assign finish0[COMMIT] = i_row[0].commit_finish;
  assign match0          = (i_row[0].rate_class == i_class[0]);

  // the adders that follow the row are all in parallel
  always_comb begin
    for (int bucket = 0; bucket < BUCKETS; bucket++) begin
      path0[bucket] = !match0 || not_after(finish0[bucket], clock_r[0][bucket]);
      pass0[bucket] = path0[bucket] ? fits_r[0][bucket] :
          not_after(finish0[bucket], limit_r[0][bucket]);
      next0[bucket] = path0[bucket] ? plus_r[0][bucket] : add(finish0[bucket], length_r[0], 1'b0);
      start0[bucket] = match0 ? finish0[bucket] : clock_r[0][bucket];
    end
    update0[PEAK]   = pass0[PEAK];
    update0[COMMIT] = pass0[PEAK] && pass0[COMMIT];
    for (int bucket = 0; bucket < BUCKETS; bucket++) begin
      out0[bucket] = update0[bucket] ? next0[bucket] : start0[bucket];
    end
  end

  function automatic color_e color_of(logic peak_pass, logic commit_pass);
    if (!peak_pass) return COLOR_RED;
    if (!commit_pass) return COLOR_YELLOW;
    return COLOR_GREEN;
  endfunction

  assign o_color[0] = color_of(pass0[PEAK], pass0[COMMIT]);

  always_comb begin
    o_row[0] = '0;
    if (!i_fail[0]) begin
      o_row[0].rate_class    = i_class[0];
      o_row[0].peak_finish   = out0[PEAK];
      o_row[0].commit_finish = out0[COMMIT];
    end
  end

  if (LANES == 1) begin : g_one

    logic unused_pair;
    assign unused_pair = i_paired ^ (^i_pair_length);

  end else begin : g_two

    // lane 1 after lane 0: V - n0, V + n0 + n1, V + B - n0 - n1, n0 + n1 <= B
    value_t pair_clock_r[BUCKETS];
    value_t pair_plus_r[BUCKETS];
    value_t pair_limit_r[BUCKETS];
    logic pair_fits_r[BUCKETS];
    value_t pair_length_r;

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

    logic match1;
    logic follows;
    logic path1[BUCKETS];
    logic pass1[BUCKETS];
    logic update1[BUCKETS];
    value_t start1[BUCKETS];
    value_t next1[BUCKETS];
    value_t out1[BUCKETS];
    value_t finish1[BUCKETS];

    assign finish1[PEAK] = i_row[1].peak_finish;
    assign finish1[COMMIT] = i_row[1].commit_finish;
    assign match1 = (i_row[1].rate_class == i_class[1]);

    // A paired lane 1 of another class, or behind a failed lane 0, finds the
    // row full. Otherwise it starts from lane 0's finish values.
    assign follows = i_paired && (i_class[1] == i_class[0]) && !i_fail[0];

    always_comb begin
      for (int bucket = 0; bucket < BUCKETS; bucket++) begin
        logic   own_path;
        logic   own_pass;
        value_t own_next;
        logic   lagging;
        own_path = !match1 || not_after(finish1[bucket], clock_r[1][bucket]);
        own_pass = own_path ? fits_r[1][bucket] : not_after(finish1[bucket], limit_r[1][bucket]);
        own_next = own_path ? plus_r[1][bucket] : add(finish1[bucket], length_r[1], 1'b0);
        lagging = not_after(finish1[bucket], pair_clock_r[bucket]);
        path1[bucket] = own_path;
        if (i_paired && !follows) begin
          pass1[bucket]  = fits_r[1][bucket];
          next1[bucket]  = plus_r[1][bucket];
          start1[bucket] = clock_r[1][bucket];
        end else if (follows && update0[bucket] && path0[bucket]) begin
          pass1[bucket]  = pair_fits_r[bucket];
          next1[bucket]  = pair_plus_r[bucket];
          start1[bucket] = out0[bucket];
        end else if (follows && update0[bucket]) begin
          pass1[bucket] = lagging ? fits_r[1][bucket] :
              not_after(finish1[bucket], pair_limit_r[bucket]);
          next1[bucket] = lagging ? plus_r[1][bucket] : add(finish1[bucket], pair_length_r, 1'b0);
          start1[bucket] = out0[bucket];
        end else begin
          pass1[bucket] = own_pass;
          next1[bucket] = own_next;
          start1[bucket] = follows ? out0[bucket] : (match1 ? finish1[bucket] : clock_r[1][bucket]);
        end
      end
      update1[PEAK]   = pass1[PEAK];
      update1[COMMIT] = pass1[PEAK] && pass1[COMMIT];
      for (int bucket = 0; bucket < BUCKETS; bucket++) begin
        out1[bucket] = update1[bucket] ? next1[bucket] : start1[bucket];
      end
    end

    assign o_color[1] = color_of(pass1[PEAK], pass1[COMMIT]);

    always_comb begin
      o_row[1] = '0;
      if (!i_fail[1]) begin
        o_row[1].rate_class    = i_class[1];
        o_row[1].peak_finish   = out1[PEAK];
        o_row[1].commit_finish = out1[COMMIT];
      end
    end

    logic unused_path;
    assign unused_path = path1[PEAK] ^ path1[COMMIT];

  end

endmodule
