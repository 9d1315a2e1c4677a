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
    // class at the correct stage, its profile at the bounds stage
    input  logic           [METER_PROFILES-1:0] i_select          [         LANES],
    output logic           [       METER_W-1:0] o_peak_clock_sel  [         LANES],
    output logic           [       METER_W-1:0] o_commit_clock_sel[         LANES],
    output logic           [ METER_BURST_W-1:0] o_peak_burst_sel  [         LANES],
    output logic           [ METER_BURST_W-1:0] o_commit_burst_sel[         LANES],
    output logic                                o_red_drop_sel    [         LANES]
);

  // The settings of an apply in cycle s are in force for keys accepted from
  // s + 1 on, which are selected in s + 1 + STAGE_SELECT, so they are loaded
  // at the end of cycle s + STAGE_SELECT. The ready stays low for APPLY_HOLD
  // cycles, so a second apply's B is at least APPLY_HOLD + 1 cycles after the
  // first's.
  localparam int APPLY_HOLD = STAGE_METER_BOUNDS + 2;
  localparam int APPLY_AT = APPLY_HOLD + 1 - STAGE_SELECT;
  localparam int COUNT_W = $clog2(APPLY_HOLD + 1);
  localparam int LOW_W = METER_FRAC_W + 8;
  localparam int HIGH_W = METER_ACC_W - LOW_W;
  localparam int BELOW_W = LOW_W - METER_FRAC_W;

  // apply timing
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               ready_r;
  logic               load;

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

  // staged copy and settings in force, none for profile 0
  meter_profile_t pending_r[METER_PROFILES];
  meter_profile_t current_r[METER_PROFILES];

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

  // Each accumulator is split after bit LOW_W, and the carry out of the low
  // part reaches the high part a cycle later. In cycle c the low part holds
  // A(c - 36) and the high part A(c - 37), so the clock of A(c - 37) comes
  // from flops alone, and that of A(c - 36) through one increment.
  function automatic logic [LOW_W:0] advance(logic [LOW_W-1:0] low, logic [METER_RATE_W-1:0] rate);
    return (LOW_W + 1)'(prefix_add(SUM_MAX_W'(low), SUM_MAX_W'(rate), 1'b0));
  endfunction

  logic [METER_W-1:0] peak_next  [METER_PROFILES];
  logic [METER_W-1:0] commit_next[METER_PROFILES];

  assign o_peak_clock[0]   = '0;
  assign o_commit_clock[0] = '0;
  assign peak_next[0]      = '0;
  assign commit_next[0]    = '0;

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
        {peak_carry_r, peak_low_r} <= advance(peak_low_r, current_r[k].peak_rate);
        {commit_carry_r, commit_low_r} <= advance(commit_low_r, current_r[k].commit_rate);
        peak_high_r <= peak_high_r + HIGH_W'(peak_carry_r);
        commit_high_r <= commit_high_r + HIGH_W'(commit_carry_r);
        peak_below_r <= peak_low_r[LOW_W-1-:BELOW_W];
        commit_below_r <= commit_low_r[LOW_W-1-:BELOW_W];
      end
    end

    assign o_peak_clock[k] = {peak_high_r, peak_below_r};
    assign o_commit_clock[k] = {commit_high_r, commit_below_r};
    assign peak_next[k] = {peak_high_r + HIGH_W'(peak_carry_r), peak_low_r[LOW_W-1-:BELOW_W]};
    assign commit_next[k] = {
      commit_high_r + HIGH_W'(commit_carry_r), commit_low_r[LOW_W-1-:BELOW_W]
    };
  end

  // profile select, one-hot, a stage ahead of its use
  for (genvar lane = 0; lane < LANES; lane++) begin : g_select
    always_ff @(posedge i_clk) begin
      logic [METER_W-1:0] peak_clock;
      logic [METER_W-1:0] commit_clock;
      logic [METER_BURST_W-1:0] peak_burst;
      logic [METER_BURST_W-1:0] commit_burst;
      logic red_drop;
      peak_clock   = '0;
      commit_clock = '0;
      peak_burst   = '0;
      commit_burst = '0;
      red_drop     = 1'b0;
      for (int k = 1; k < METER_PROFILES; k++) begin
        if (i_select[lane][k]) begin
          peak_clock |= peak_next[k];
          commit_clock |= commit_next[k];
          peak_burst |= current_r[k].peak_burst;
          commit_burst |= current_r[k].commit_burst;
          red_drop |= current_r[k].red_drop;
        end
      end
      o_peak_clock_sel[lane]   <= peak_clock;
      o_commit_clock_sel[lane] <= commit_clock;
      o_peak_burst_sel[lane]   <= peak_burst;
      o_commit_burst_sel[lane] <= commit_burst;
      o_red_drop_sel[lane]     <= red_drop;
    end
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  a_apply_when_ready :
  assert property (disable iff (!i_rst_n) i_apply |-> o_apply_ready);

  a_apply_hold :
  assert property (disable iff (!i_rst_n) i_rst_n && i_apply |=> !o_apply_ready [* APPLY_HOLD]);

  a_load_once :
  assert property (disable iff (!i_rst_n) i_rst_n && i_apply |-> ##(STAGE_SELECT) load);

  a_profile_zero :
  assert property (disable iff (!i_rst_n) current_r[0] == '0);

  // the clock a stage ahead is the one that the bounds stage then reads
  for (genvar k = 1; k < METER_PROFILES; k++) begin : g_clock_check
    logic [METER_W-1:0] peak_next_r;
    logic [METER_W-1:0] commit_next_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        peak_next_r   <= '0;
        commit_next_r <= '0;
      end else begin
        peak_next_r   <= peak_next[k];
        commit_next_r <= commit_next[k];
      end
    end

    a_next_clock :
    assert property (disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> o_peak_clock[k] == peak_next_r && o_commit_clock[k] == commit_next_r);
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_select_check
    a_select_one_hot :
    assert property (disable iff (!i_rst_n) $onehot0(i_select[lane]));
  end
`endif

endmodule
