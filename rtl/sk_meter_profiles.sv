module sk_meter_profiles
  import sk_pkg::*;
#(
    parameter int LANES = 1
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  meter_profile_t                      i_profiles        [METER_PROFILES],
    input  logic                                i_apply,
    output logic                                o_apply_ready,
    output logic           [       METER_W-1:0] o_peak_clock      [METER_PROFILES],
    output logic           [       METER_W-1:0] o_commit_clock    [METER_PROFILES],
    // bounds stage
    input  logic           [METER_PROFILES-1:0] i_select          [         LANES],
    output logic           [       METER_W-1:0] o_peak_clock_sel  [         LANES],
    output logic           [       METER_W-1:0] o_commit_clock_sel[         LANES],
    output logic           [ METER_BURST_W-1:0] o_peak_burst_sel  [         LANES],
    output logic           [ METER_BURST_W-1:0] o_commit_burst_sel[         LANES],
    output logic                                o_red_drop_sel    [         LANES]
);

  // The settings of an apply in cycle s are in force for keys accepted from
  // s + 1 on, which reach the bounds stage in s + 1 + STAGE_METER_BOUNDS, so
  // they are loaded at the end of cycle s + STAGE_METER_BOUNDS. The ready
  // stays low for APPLY_HOLD cycles, so a second apply's B is at least
  // APPLY_HOLD + 1 cycles after the first's.
  localparam int APPLY_HOLD = STAGE_METER_BOUNDS + 2;
  localparam int APPLY_AT = APPLY_HOLD + 1 - STAGE_METER_BOUNDS;
  localparam int COUNT_W = $clog2(APPLY_HOLD + 1);
  localparam int LOW_W = METER_FRAC_W + 8;
  localparam int HIGH_W = METER_ACC_W - LOW_W;
  localparam int BELOW_W = LOW_W - METER_FRAC_W;

  // apply timing
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               ready_r;
  logic               load;
  logic               load_rates;

  always_comb begin
    if (i_apply) count_nxt = COUNT_W'(APPLY_HOLD);
    else if (count_r != '0) count_nxt = count_r - 1'b1;
    else count_nxt = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      ready_r <= 1'b0;
    end else begin
      count_r <= count_nxt;
      ready_r <= (count_nxt == '0);
    end
  end

  assign o_apply_ready = ready_r;
  assign load = (count_r == COUNT_W'(APPLY_AT));
  assign load_rates = (count_r == COUNT_W'(APPLY_AT + 1));

  // staged copy and settings in force, none for profile 0
  meter_profile_t pending_r[METER_PROFILES];
  meter_profile_t current_r[METER_PROFILES];
  logic [METER_RATE_W-1:0] peak_rate_r[METER_PROFILES];
  logic [METER_RATE_W-1:0] commit_rate_r[METER_PROFILES];

  always_ff @(posedge i_clk) begin
    if (i_apply) begin
      for (int k = 1; k < METER_PROFILES; k++) pending_r[k] <= i_profiles[k];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < METER_PROFILES; k++) current_r[k] <= '0;
    end else if (load) begin
      for (int k = 1; k < METER_PROFILES; k++) current_r[k] <= pending_r[k];
    end
  end

  // the clocks run a cycle ahead of the bounds stage, so their rates load a cycle earlier
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < METER_PROFILES; k++) begin
        peak_rate_r[k]   <= '0;
        commit_rate_r[k] <= '0;
      end
    end else if (load_rates) begin
      for (int k = 1; k < METER_PROFILES; k++) begin
        peak_rate_r[k]   <= pending_r[k].peak_rate;
        commit_rate_r[k] <= pending_r[k].commit_rate;
      end
    end
  end

  // Each accumulator is split after bit LOW_W, and the carry out of the low
  // part reaches the high part a cycle later. In cycle c the low part holds
  // A(c - 36) and the high part A(c - 37), so the clock of A(c - 37) comes
  // from flops alone.
  function automatic logic [LOW_W:0] advance(logic [LOW_W-1:0] low, logic [METER_RATE_W-1:0] rate);
    return (LOW_W + 1)'(prefix_add(SUM_MAX_W'(low), SUM_MAX_W'(rate), 1'b0));
  endfunction

  assign o_peak_clock[0]   = '0;
  assign o_commit_clock[0] = '0;

  for (genvar k = 1; k < METER_PROFILES; k++) begin : g_clock
    logic [LOW_W-1:0] peak_low_r;
    logic [LOW_W-1:0] commit_low_r;
    logic peak_carry_r;
    logic commit_carry_r;
    logic [HIGH_W-1:0] peak_high_r;
    logic [HIGH_W-1:0] commit_high_r;
    logic [BELOW_W-1:0] peak_below_r;
    logic [BELOW_W-1:0] commit_below_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        peak_low_r <= '0;
        commit_low_r <= '0;
        peak_carry_r <= 1'b0;
        commit_carry_r <= 1'b0;
        peak_high_r <= '0;
        commit_high_r <= '0;
        peak_below_r <= '0;
        commit_below_r <= '0;
      end else begin
        {peak_carry_r, peak_low_r} <= advance(peak_low_r, peak_rate_r[k]);
        {commit_carry_r, commit_low_r} <= advance(commit_low_r, commit_rate_r[k]);
        peak_high_r <= peak_high_r + HIGH_W'(peak_carry_r);
        commit_high_r <= commit_high_r + HIGH_W'(commit_carry_r);
        peak_below_r <= peak_low_r[LOW_W-1-:BELOW_W];
        commit_below_r <= commit_low_r[LOW_W-1-:BELOW_W];
      end
    end

    assign o_peak_clock[k]   = {peak_high_r, peak_below_r};
    assign o_commit_clock[k] = {commit_high_r, commit_below_r};
  end

  // profile select, one-hot
  for (genvar lane = 0; lane < LANES; lane++) begin : g_select
    always_comb begin
      o_peak_clock_sel[lane]   = '0;
      o_commit_clock_sel[lane] = '0;
      o_peak_burst_sel[lane]   = '0;
      o_commit_burst_sel[lane] = '0;
      o_red_drop_sel[lane]     = 1'b0;
      for (int k = 1; k < METER_PROFILES; k++) begin
        if (i_select[lane][k]) begin
          o_peak_clock_sel[lane] |= o_peak_clock[k];
          o_commit_clock_sel[lane] |= o_commit_clock[k];
          o_peak_burst_sel[lane] |= current_r[k].peak_burst;
          o_commit_burst_sel[lane] |= current_r[k].commit_burst;
          o_red_drop_sel[lane] |= current_r[k].red_drop;
        end
      end
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  a_apply_when_ready :
  assert property (disable iff (!i_rst_n) i_apply |-> o_apply_ready);

  a_apply_hold :
  assert property (disable iff (!i_rst_n) i_apply |=> !o_apply_ready [* APPLY_HOLD]);

  a_load_once :
  assert property (disable iff (!i_rst_n) i_apply |-> ##(STAGE_METER_BOUNDS) load);

  a_profile_zero :
  assert property (disable iff (!i_rst_n) current_r[0] == '0 && peak_rate_r[0] == '0 &&
      commit_rate_r[0] == '0);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_select_check
    a_select_one_hot :
    assert property (disable iff (!i_rst_n) $onehot0(i_select[lane]));
  end
`endif

endmodule
