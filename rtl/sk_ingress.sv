module sk_ingress
  import sk_pkg::*;
#(
    parameter int LANES = 1
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_key_tvalid,
    output logic                             o_key_tready,
    input  logic      [     LANES*KEY_W-1:0] i_key_tdata,
    input  logic      [LANES*KEY_KEEP_W-1:0] i_key_tkeep,
    input  logic                             i_init_done,
    input  logic                             i_res_pop,
    output lane_key_t                        o_key          [LANES],
    output logic      [     KEY_COUNT_W-1:0] o_keys_accepted
);

  localparam int CREDIT_W = $clog2(RESULT_FIFO_DEPTH + 1);
  localparam logic [CREDIT_W-1:0] CREDIT_MAX = CREDIT_W'(CREDIT_LIMIT);

  logic [SLOT_W-1:0] slot_r;
  logic [CREDIT_W-1:0] credit_r;
  logic [CREDIT_W-1:0] credit_nxt;
  logic accept;
  logic beat_has_key;
  logic take_credit;

  logic [LANES-1:0] lane_present;
  logic [LANES-1:0] lane_full;
  logic [LANES-1:0] valid1_r;
  logic [LANES-1:0] bad_keep1_r;
  key_t key1_r[LANES];

  // lanes of the beat
  for (genvar lane = 0; lane < LANES; lane++) begin : g_keep
    assign lane_present[lane] = |i_key_tkeep[lane*KEY_KEEP_W+:KEY_KEEP_W];
    assign lane_full[lane] = &i_key_tkeep[lane*KEY_KEEP_W+:KEY_KEEP_W];
  end

  assign beat_has_key = |lane_present;

  // admission
  assign o_key_tready = i_rst_n && i_init_done && (slot_r != SLOT_W'(IDLE_SLOT)) &&
      (credit_r <= CREDIT_MAX);
  assign accept = i_key_tvalid && o_key_tready;

  // a beat without a key is taken and dropped, and holds no credit
  assign take_credit = accept && beat_has_key;

  always_comb begin
    credit_nxt = credit_r;
    if (take_credit && !i_res_pop) credit_nxt = credit_r + 1'b1;
    if (!take_credit && i_res_pop) credit_nxt = credit_r - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r   <= '0;
      credit_r <= '0;
    end else begin
      slot_r   <= slot_r + 1'b1;
      credit_r <= credit_nxt;
    end
  end

  // stage 1 capture
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid1_r <= '0;
    else valid1_r <= {LANES{accept}} & lane_present;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    always_ff @(posedge i_clk) begin
      if (accept && lane_present[lane]) begin
        key1_r[lane] <= key_t'(i_key_tdata[lane*KEY_W+:KEY_W]);
        bad_keep1_r[lane] <= !lane_full[lane];
      end
    end

    always_comb begin
      o_key[lane].valid = valid1_r[lane];
      o_key[lane].bad_keep = bad_keep1_r[lane];
      o_key[lane].key = key1_r[lane];
    end
  end

  always_comb begin
    o_keys_accepted = '0;
    for (int lane = 0; lane < LANES; lane++) o_keys_accepted += KEY_COUNT_W'(valid1_r[lane]);
  end

  // the result queue holds every credited beat but the one in its output register
  if (CREDIT_LIMIT > RESULT_FIFO_DEPTH) begin : g_depth_check
    $error(
        "a credit limit of %0d overflows a result queue of %0d", CREDIT_LIMIT, RESULT_FIFO_DEPTH
    );
  end

  if (LANES < 1 || LANES > MAX_LANES) begin : g_lanes_check
    $error("LANES is %0d, outside 1 to %0d", LANES, MAX_LANES);
  end

`ifndef SYNTHESIS
  logic [ADMIT_SLOTS-2:0] accept_window_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) accept_window_r <= '0;
    else accept_window_r <= {accept_window_r[ADMIT_SLOTS-3:0], accept};
  end

  a_seven_in_eight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      {accept_window_r, accept}
  ) <= ADMIT_SLOTS - 1);

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_MAX + 1'b1);

  a_pop_has_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_pop |-> credit_r != '0);

  a_no_accept_in_idle_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> slot_r != SLOT_W'(IDLE_SLOT));

  a_ready_needs_init :
  assert property (@(posedge i_clk) o_key_tready |-> i_rst_n && i_init_done);

  a_empty_beat_no_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && accept && !beat_has_key |=> credit_r == $past(
      credit_r
  ) - CREDIT_W'($past(
      i_res_pop
  )));

  a_keys_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_keys_accepted == KEY_COUNT_W'($countones(
      valid1_r
  )) && 32'(o_keys_accepted) <= LANES);

  a_stage1_from_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && valid1_r != '0 |-> $past(
      accept
  ));
`endif

endmodule
