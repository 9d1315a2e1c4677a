module sk_keyline
  import sk_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  line_t                i_line,
    input  logic   [EPOCH_W-1:0] i_root_epoch,
    output line_t                o_line      [LATENCY],
    output drain_t               o_drain
);

  localparam int FIRST = STAGE_ROOT + 1;
  localparam int LAST = LATENCY - 1;
  localparam int DRAIN_FIRST = STAGE_ROOT + 1;
  localparam int DRAIN_LAST = STAGE_LAST_READ;

  logic [LAST:FIRST+1] valid_r;
  line_t line_r[FIRST+1:LAST];

  // delay line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid_r <= '0;
    else valid_r <= {valid_r[LAST-1:FIRST+1], i_line.valid};
  end

  // payload moves only behind a valid key
  always_ff @(posedge i_clk) begin
    if (i_line.valid) line_r[FIRST+1] <= i_line;
    for (int stage = FIRST + 2; stage <= LAST; stage++) begin
      if (valid_r[stage-1]) line_r[stage] <= line_r[stage-1];
    end
  end

  always_comb begin
    for (int stage = 0; stage < LATENCY; stage++) o_line[stage] = '0;
    o_line[FIRST] = i_line;
    for (int stage = FIRST + 1; stage <= LAST; stage++) begin
      o_line[stage] = line_r[stage];
      o_line[stage].valid = valid_r[stage];
    end
  end

  // oldest key that can still read a memory
  always_comb begin
    o_drain.root_epoch = i_root_epoch;
    o_drain.busy = 1'b0;
    o_drain.oldest_epoch = i_root_epoch;
    for (int stage = DRAIN_FIRST; stage <= DRAIN_LAST; stage++) begin
      if (o_line[stage].valid) begin
        o_drain.busy = 1'b1;
        o_drain.oldest_epoch = o_line[stage].epoch;
      end
    end
  end

`ifndef SYNTHESIS
  logic [EPOCH_W-1:0] previous_oldest_r;
  logic previous_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      previous_busy_r   <= 1'b0;
      previous_oldest_r <= '0;
    end else begin
      previous_busy_r   <= o_drain.busy;
      previous_oldest_r <= o_drain.oldest_epoch;
    end
  end

  // the oldest epoch in flight never moves backwards while keys remain
  a_oldest_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      previous_busy_r && o_drain.busy |-> !epoch_older(
      o_drain.oldest_epoch, previous_oldest_r
  ));

  a_stage_epoch_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_line[DRAIN_FIRST].valid |-> !epoch_older(
      i_root_epoch, o_line[DRAIN_FIRST].epoch
  ));
`endif

endmodule
