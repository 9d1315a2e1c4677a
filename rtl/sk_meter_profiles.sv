module sk_meter_profiles
  import sk_pkg::*;
#(
    parameter int LANES = 1
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  meter_profile_t                     i_profiles        [METER_PROFILES],
    input  logic                               i_apply,
    output logic                               o_apply_ready,
    output logic           [      METER_W-1:0] o_peak_clock      [METER_PROFILES],
    output logic           [      METER_W-1:0] o_commit_clock    [METER_PROFILES],
    // bounds stage
    input  logic           [ RATE_CLASS_W-1:0] i_select          [         LANES],
    output logic           [      METER_W-1:0] o_peak_clock_sel  [         LANES],
    output logic           [      METER_W-1:0] o_commit_clock_sel[         LANES],
    output logic           [METER_BURST_W-1:0] o_peak_burst_sel  [         LANES],
    output logic           [METER_BURST_W-1:0] o_commit_burst_sel[         LANES],
    output logic                               o_red_drop_sel    [         LANES]
);

  // The settings of an apply in cycle s are in force for keys accepted from
  // s + 1 on, which reach the bounds stage in s + 1 + STAGE_METER_BOUNDS, so
  // they are loaded at the end of cycle s + STAGE_METER_BOUNDS. The ready
  // stays low for APPLY_HOLD cycles, so a second apply's B is at least
  // APPLY_HOLD + 1 cycles after the first's.
  localparam int APPLY_HOLD = STAGE_METER_BOUNDS + 2;
  localparam int APPLY_AT = APPLY_HOLD + 1 - STAGE_METER_BOUNDS;
  localparam int COUNT_W = $clog2(APPLY_HOLD + 1);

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

  // staged copy and settings in force; profile 0 is never metered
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

  function automatic logic [METER_ACC_W-1:0] advance(logic [METER_ACC_W-1:0] accumulator,
                                                     logic [METER_RATE_W-1:0] rate);
    return METER_ACC_W'(prefix_add(SUM_MAX_W'(accumulator), SUM_MAX_W'(rate), 1'b0));
  endfunction

  // virtual clocks, A(t + 1) = A(t) + R(t) one bounds stage late
  logic [METER_ACC_W-1:0] peak_acc_r  [METER_PROFILES];
  logic [METER_ACC_W-1:0] commit_acc_r[METER_PROFILES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < METER_PROFILES; k++) begin
        peak_acc_r[k]   <= '0;
        commit_acc_r[k] <= '0;
      end
    end else begin
      peak_acc_r[0]   <= '0;
      commit_acc_r[0] <= '0;
      for (int k = 1; k < METER_PROFILES; k++) begin
        peak_acc_r[k]   <= advance(peak_acc_r[k], current_r[k].peak_rate);
        commit_acc_r[k] <= advance(commit_acc_r[k], current_r[k].commit_rate);
      end
    end
  end

  always_comb begin
    for (int k = 0; k < METER_PROFILES; k++) begin
      o_peak_clock[k]   = peak_acc_r[k][METER_ACC_W-1-:METER_W];
      o_commit_clock[k] = commit_acc_r[k][METER_ACC_W-1-:METER_W];
    end
  end

  // profile select
  for (genvar lane = 0; lane < LANES; lane++) begin : g_select
    assign o_peak_clock_sel[lane]   = o_peak_clock[i_select[lane]];
    assign o_commit_clock_sel[lane] = o_commit_clock[i_select[lane]];
    assign o_peak_burst_sel[lane]   = current_r[i_select[lane]].peak_burst;
    assign o_commit_burst_sel[lane] = current_r[i_select[lane]].commit_burst;
    assign o_red_drop_sel[lane]     = current_r[i_select[lane]].red_drop;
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
  assert property (disable iff (!i_rst_n) current_r[0] == '0 && peak_acc_r[0] == '0 &&
      commit_acc_r[0] == '0);
`endif

endmodule
