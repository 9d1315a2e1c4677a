module sk_csr_counters
  import sk_pkg::*;
#(
    parameter int COUNT_W = 32,
    parameter int LOST_W  = 8
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_key_accepted,
    input  result_events_t               i_events,
    input  logic                         i_corrected,
    input  logic                         i_image_error,
    input  logic                         i_commit_refused,
    input  logic           [ LOST_W-1:0] i_lost_count,
    input  logic           [        3:0] i_select,
    output logic           [COUNT_W-1:0] o_value
);

  logic [COUNTERS-1:0] event_r;
  logic [LOST_W-1:0] lost_r;
  logic [COUNTERS-1:0][COUNT_W-1:0] step;
  logic [COUNTERS-1:0][COUNT_W-1:0] count_r;

  // events are registered first to keep the adders off the unit boundaries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_r <= '0;
      lost_r  <= '0;
    end else begin
      event_r <= '0;
      event_r[COUNT_KEYS] <= i_key_accepted || i_events.key;
      event_r[COUNT_RESULTS] <= i_events.result;
      event_r[COUNT_HITS] <= i_events.hit;
      event_r[COUNT_SPILL_HITS] <= i_events.spill_hit;
      event_r[COUNT_MISSES] <= i_events.miss;
      event_r[COUNT_UNCORRECTABLE] <= i_events.uncorrectable;
      event_r[COUNT_BAD_KEYS] <= i_events.bad_key;
      event_r[COUNT_CORRECTED] <= i_corrected;
      event_r[COUNT_IMAGE_ERRORS] <= i_image_error;
      event_r[COUNT_COMMIT_REFUSALS] <= i_commit_refused;
      event_r[COUNT_LOST_REPORTS] <= (i_lost_count != '0);
      event_r[COUNT_ROUTE_HITS] <= i_events.route_hit;
      event_r[COUNT_ROUTE_MISSES] <= i_events.route_miss;
      lost_r <= i_lost_count;
    end
  end

  // several reports can be lost in one cycle, so that counter adds their number
  for (genvar index = 0; index < COUNTERS; index++) begin : g_step
    if (index == COUNT_LOST_REPORTS) begin : g_lost
      assign step[index] = COUNT_W'(lost_r);
    end else begin : g_event
      assign step[index] = COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < COUNTERS; index++) begin
      if (!i_rst_n) count_r[index] <= '0;
      else if (event_r[index]) count_r[index] <= count_r[index] + step[index];
    end
  end

  assign o_value = (32'(i_select) < COUNTERS) ? count_r[i_select] : '0;

`ifndef SYNTHESIS
  for (genvar index = 0; index < COUNTERS; index++) begin : g_check
    a_count_on_event :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> count_r[index] == $past(
        count_r[index] + (event_r[index] ? step[index] : '0)
    ));
  end
`endif

endmodule
