module sk_csr_counters
  import sk_pkg::*;
#(
    parameter int COUNT_W = 32,
    parameter int LANES   = 1,
    parameter int LOST_W  = 8
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic           [KEY_COUNT_W-1:0] i_keys_accepted,
    input  result_events_t                   i_events        [LANES],
    input  logic                             i_corrected,
    input  logic                             i_image_error,
    input  logic                             i_commit_refused,
    input  logic           [     LOST_W-1:0] i_lost_count,
    input  logic           [            3:0] i_select,
    output logic           [    COUNT_W-1:0] o_value
);

  localparam int EVENT_W = $clog2(LANES + 1);

  // events of each lane, and of the shared sources in lane 0
  logic [COUNTERS-1:0][LANES-1:0] lane_event;

  always_comb begin
    lane_event = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_event[COUNT_KEYS][lane] = (32'(i_keys_accepted) > lane) || i_events[lane].key;
      lane_event[COUNT_RESULTS][lane] = i_events[lane].result;
      lane_event[COUNT_HITS][lane] = i_events[lane].hit;
      lane_event[COUNT_SPILL_HITS][lane] = i_events[lane].spill_hit;
      lane_event[COUNT_MISSES][lane] = i_events[lane].miss;
      lane_event[COUNT_UNCORRECTABLE][lane] = i_events[lane].uncorrectable;
      lane_event[COUNT_BAD_KEYS][lane] = i_events[lane].bad_key;
      lane_event[COUNT_ROUTE_HITS][lane] = i_events[lane].route_hit;
      lane_event[COUNT_ROUTE_MISSES][lane] = i_events[lane].route_miss;
      lane_event[COUNT_GREEN][lane] = i_events[lane].green;
      lane_event[COUNT_YELLOW][lane] = i_events[lane].yellow;
      lane_event[COUNT_RED][lane] = i_events[lane].red;
    end
    lane_event[COUNT_CORRECTED][0] = i_corrected;
    lane_event[COUNT_IMAGE_ERRORS][0] = i_image_error;
    lane_event[COUNT_COMMIT_REFUSALS][0] = i_commit_refused;
    lane_event[COUNT_LOST_REPORTS][0] = (i_lost_count != '0);
  end

  logic [COUNTERS-1:0][EVENT_W-1:0] event_count;

  always_comb begin
    for (int index = 0; index < COUNTERS; index++) begin
      event_count[index] = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        event_count[index] += EVENT_W'(lane_event[index][lane]);
      end
    end
  end

  logic [COUNTERS-1:0][EVENT_W-1:0] event_r;
  logic [LOST_W-1:0] lost_r;
  logic [COUNTERS-1:0][COUNT_W-1:0] step;
  logic [COUNTERS-1:0][COUNT_W-1:0] count_r;

  // events are registered first to keep the adders off the unit boundaries
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_r <= '0;
      lost_r  <= '0;
    end else begin
      event_r <= event_count;
      lost_r  <= i_lost_count;
    end
  end

  // several reports can be lost in one cycle, so that counter adds their number
  for (genvar index = 0; index < COUNTERS; index++) begin : g_step
    if (index == COUNT_LOST_REPORTS) begin : g_lost
      assign step[index] = COUNT_W'(lost_r);
    end else begin : g_event
      assign step[index] = COUNT_W'(event_r[index]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int index = 0; index < COUNTERS; index++) begin
      if (!i_rst_n) count_r[index] <= '0;
      else if (event_r[index] != '0) count_r[index] <= count_r[index] + step[index];
    end
  end

  assign o_value = (32'(i_select) < COUNTERS) ? count_r[i_select] : '0;

  if (LANES < 1 || LANES > 2) begin : g_lanes_check
    $error("the counters take 1 or 2 lanes, not %0d", LANES);
  end

`ifndef SYNTHESIS
  for (genvar index = 0; index < COUNTERS; index++) begin : g_check
    a_count_on_event :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> count_r[index] == $past(
        count_r[index] + ((event_r[index] != '0) ? step[index] : '0)
    ));

    a_events_per_lane :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(event_r[index]) <= LANES);
  end

  a_keys_per_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(i_keys_accepted) <= LANES);
`endif

endmodule
