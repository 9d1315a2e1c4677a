module sk_resq
  import sk_pkg::*;
#(
    parameter int LANES = 1
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_push,
    input  logic          [           LANES-1:0] i_keep,
    input  result_t                              i_result    [LANES],
    input  route_result_t                        i_route     [LANES],
    input  meter_result_t                        i_meter     [LANES],
    output logic                                 o_res_tvalid,
    input  logic                                 i_res_tready,
    output logic          [     LANES*RES_W-1:0] o_res_tdata,
    output logic          [   LANES*TUSER_W-1:0] o_res_tuser,
    output logic          [LANES*RES_KEEP_W-1:0] o_res_tkeep,
    output logic                                 o_pop
);

  localparam int DEPTH = RESULT_FIFO_DEPTH;
  localparam int INDEX_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(DEPTH - 1);
  localparam int SIDEBAND_W = ROUTE_RES_W + METER_RES_W;

  // the sideband is the low part of TUSER
  typedef struct packed {
    meter_result_t meter;
    route_result_t route;
  } sideband_t;

  typedef struct packed {
    sideband_t sideband;
    result_t   result;
  } lane_entry_t;

  typedef struct packed {
    logic [LANES-1:0]        keep;
    lane_entry_t [LANES-1:0] lane;
  } entry_t;

  entry_t push_entry;
  logic [INDEX_W-1:0] head_r;
  logic [INDEX_W-1:0] tail_r;
  logic [COUNT_W-1:0] count_r;
  logic out_valid_r;
  entry_t out_data_r;

  entry_t head_entry;
  logic out_load;
  logic take_entry;
  logic bypass;
  logic store;

  // an empty lane is queued as zero
  always_comb begin
    push_entry.keep = i_keep;
    for (int lane = 0; lane < LANES; lane++) begin
      push_entry.lane[lane] = '0;
      if (i_keep[lane]) begin
        push_entry.lane[lane].result   = i_result[lane];
        push_entry.lane[lane].sideband = '{meter: i_meter[lane], route: i_route[lane]};
      end
    end
  end

  // the output register takes the oldest entry, or a push straight into an empty queue
  assign o_pop = out_valid_r && i_res_tready;
  assign out_load = !out_valid_r || i_res_tready;
  assign take_entry = out_load && (count_r != '0);
  assign bypass = out_load && (count_r == '0) && i_push;
  assign store = i_push && !bypass;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
      out_data_r  <= '0;
    end else if (out_load) begin
      out_valid_r <= take_entry || bypass;
      if (take_entry) out_data_r <= head_entry;
      else if (bypass) out_data_r <= push_entry;
    end
  end

  // entries, two arrays for each lane
  // Synthesis builds an array of flops only up to 4,096 bits, and one lane's
  // entries hold 4,200, so the sideband keeps an array of its own.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_entry
    typedef struct packed {
      logic    keep;
      result_t result;
    } slot_t;

    slot_t slot_r[DEPTH];
    sideband_t sideband_r[DEPTH];
    slot_t head_slot;
    sideband_t head_sideband;

    always_ff @(posedge i_clk) begin
      if (store) begin
        slot_r[tail_r] <= '{keep: push_entry.keep[lane], result: push_entry.lane[lane].result};
        sideband_r[tail_r] <= push_entry.lane[lane].sideband;
      end
    end

    // and-or select so that no index past the last entry is read
    always_comb begin
      head_slot = '0;
      head_sideband = '0;
      for (int index = 0; index < DEPTH; index++) begin
        head_slot |= slot_r[index] & {$bits(slot_t) {head_r == INDEX_W'(index)}};
        head_sideband |= sideband_r[index] & {$bits(sideband_t) {head_r == INDEX_W'(index)}};
      end
    end

    assign head_entry.keep[lane] = head_slot.keep;
    assign head_entry.lane[lane] = '{sideband: head_sideband, result: head_slot.result};
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      if (take_entry) head_r <= (head_r == LAST_INDEX) ? '0 : head_r + 1'b1;
      if (store) tail_r <= (tail_r == LAST_INDEX) ? '0 : tail_r + 1'b1;
      if (store && !take_entry) count_r <= count_r + 1'b1;
      if (!store && take_entry) count_r <= count_r - 1'b1;
    end
  end

  assign o_res_tvalid = out_valid_r;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    assign o_res_tdata[lane*RES_W+:RES_W] = RES_W'(out_data_r.lane[lane].result);
    assign o_res_tuser[lane*TUSER_W+:TUSER_W] = TUSER_W'(out_data_r.lane[lane].sideband);
    assign o_res_tkeep[lane*RES_KEEP_W+:RES_KEEP_W] = {RES_KEEP_W{out_data_r.keep[lane]}};
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) store |-> count_r < COUNT_W'(DEPTH));

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= COUNT_W'(DEPTH));

  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_res_tvalid && !i_res_tready |=> o_res_tvalid);

  a_data_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_res_tvalid && !i_res_tready |=> $stable(
      o_res_tdata
  ) && $stable(
      o_res_tuser
  ));

  a_keep_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_res_tvalid && !i_res_tready |=> $stable(
      o_res_tkeep
  ));

  // a beat in the queue carries at least one key
  a_push_has_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> i_keep != '0);

  a_keep_needs_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_push |-> i_keep == '0);

  a_beat_has_lane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_res_tvalid |-> o_res_tkeep != '0);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    // TUSER above the meter result is reserved
    a_tuser_reserved_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_res_tuser[lane*TUSER_W+SIDEBAND_W+:TUSER_W-SIDEBAND_W] == '0);

    a_color_only_metered :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_res_tvalid && !out_data_r.lane[lane].sideband.meter.metered |->
        out_data_r.lane[lane].sideband.meter.color == COLOR_GREEN);

    a_empty_lane_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_res_tvalid && !out_data_r.keep[lane] |->
        o_res_tdata[lane*RES_W+:RES_W] == '0 && o_res_tuser[lane*TUSER_W+:TUSER_W] == '0);
  end

  a_no_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r != '0 |-> o_res_tvalid);
`endif

endmodule
