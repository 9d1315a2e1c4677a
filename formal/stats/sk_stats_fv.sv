module sk_stats_fv
  import sk_pkg::*;
#(
    parameter int RULES = 4,
    parameter int LANES = 1,
    parameter int PACKET_W = 3,
    parameter int BYTE_W = 5
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    input logic [          LANES-1:0] i_valid,
    input logic [LANES*RULE_ID_W-1:0] i_rule_id,
    input logic [       LANES*16-1:0] i_length,
    input logic                       i_snap,
    input logic [      RULE_ID_W-1:0] i_snap_rule,
    input logic [      RULE_ID_W-1:0] i_watch,

    output logic o_init_done,
    output logic o_snap_busy,
    output logic o_snap_valid,
    output logic [PACKET_W-1:0] o_snap_packets,
    output logic [BYTE_W-1:0] o_snap_bytes,
    output logic [1:0] o_snap_flags,
    output logic o_saturated
);

  localparam int RULE_BITS = $clog2(RULES);
  localparam int FLAGS_W = 2;
  localparam int COUNTER_W = FLAGS_W + BYTE_W + PACKET_W;
  localparam longint PACKET_MAX = (longint'(1) << PACKET_W) - 1;
  localparam longint BYTE_MAX = (longint'(1) << BYTE_W) - 1;

  stats_event_t stats[LANES];
  logic init_done;
  logic snap_busy;
  logic snap_valid;
  logic [PACKET_W-1:0] snap_packets;
  logic [BYTE_W-1:0] snap_bytes;
  logic [FLAGS_W-1:0] snap_flags;
  logic saturated;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      stats[lane] = '0;
      stats[lane].valid = i_valid[lane];
      stats[lane].rule_id = i_rule_id[lane*RULE_ID_W+:RULE_ID_W];
      stats[lane].frame_length = i_length[lane*16+:16];
    end
  end

  sk_stats #(
      .RULES   (RULES),
      .LANES   (LANES),
      .PACKET_W(PACKET_W),
      .BYTE_W  (BYTE_W)
  ) u_stats (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_init_done   (init_done),
      .i_stats       (stats),
      .i_snap        (i_snap),
      .i_snap_rule   (i_snap_rule),
      .o_snap_busy   (snap_busy),
      .o_snap_valid  (snap_valid),
      .o_snap_packets(snap_packets),
      .o_snap_bytes  (snap_bytes),
      .o_snap_flags  (snap_flags),
      .o_saturated   (saturated)
  );

  assign o_init_done = init_done;
  assign o_snap_busy = snap_busy;
  assign o_snap_valid = snap_valid;
  assign o_snap_packets = snap_packets;
  assign o_snap_bytes = snap_bytes;
  assign o_snap_flags = snap_flags;
  assign o_saturated = saturated;

  // one hit added to a counter row {flags, bytes, packets}, saturating each field
  function automatic logic [COUNTER_W-1:0] add_hit(logic [COUNTER_W-1:0] row, logic [15:0] length);
    longint packets;
    longint bytes;
    logic [FLAGS_W-1:0] flags;
    packets = longint'(row[PACKET_W-1:0]) + 1;
    bytes   = longint'(row[PACKET_W+:BYTE_W]) + longint'(length);
    flags   = row[PACKET_W+BYTE_W+:FLAGS_W];
    if (packets > PACKET_MAX) begin
      packets  = PACKET_MAX;
      flags[0] = 1'b1;
    end
    if (bytes > BYTE_MAX) begin
      bytes = BYTE_MAX;
      flags[1] = 1'b1;
    end
    return {flags, BYTE_W'(bytes), PACKET_W'(packets)};
  endfunction

  // two rows added, each sum at most its maximum, a flag set by either row or by a sum
  // above the maximum
  function automatic logic [COUNTER_W-1:0] add_rows(logic [COUNTER_W-1:0] a,
                                                    logic [COUNTER_W-1:0] b);
    longint packets;
    longint bytes;
    logic [FLAGS_W-1:0] flags;
    packets = longint'(a[PACKET_W-1:0]) + longint'(b[PACKET_W-1:0]);
    bytes   = longint'(a[PACKET_W+:BYTE_W]) + longint'(b[PACKET_W+:BYTE_W]);
    flags   = a[PACKET_W+BYTE_W+:FLAGS_W] | b[PACKET_W+BYTE_W+:FLAGS_W];
    if (packets > PACKET_MAX) begin
      packets  = PACKET_MAX;
      flags[0] = 1'b1;
    end
    if (bytes > BYTE_MAX) begin
      bytes = BYTE_MAX;
      flags[1] = 1'b1;
    end
    return {flags, BYTE_W'(bytes), PACKET_W'(packets)};
  endfunction

  // one watched rule, held from reset on
  logic [RULE_BITS-1:0] watch;

  assign watch = i_watch[RULE_BITS-1:0];

`ifdef FORMAL
  // reset first, then the input rules of the unit
  logic started_r = 1'b0;
  logic [RULE_ID_W-1:0] watch_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    watch_r   <= i_watch;
  end

  always_comb begin
    if (!started_r) assume (!i_rst_n);
    if (started_r) assume (i_watch == watch_r);
    if (i_valid != '0) assume (init_done);
    if (i_snap) assume (!snap_busy);
  end
`endif

  // the watched rule of each lane in the order operations enter the pipeline,
  // with the value each watched operation must find carried beside it
  logic snap_watch;
  logic [COUNTER_W-1:0] lane_shadow[LANES];
  logic [LANES-1:0] lane_forward_ok;

  assign snap_watch = u_stats.issue_snap && (u_stats.snap_rule_r == watch);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_watch
    logic [PACKET_W-1:0] shadow_packets_r;
    logic [BYTE_W-1:0] shadow_bytes_r;
    logic [FLAGS_W-1:0] shadow_flags_r;
    logic [COUNTER_W-1:0] shadow;
    logic [COUNTER_W-1:0] shadow_next;
    logic update_watch;
    logic watch1_r;
    logic watch2_r;
    logic [COUNTER_W-1:0] expected1_r;
    logic [COUNTER_W-1:0] expected2_r;

    assign shadow = {shadow_flags_r, shadow_bytes_r, shadow_packets_r};
    assign update_watch = u_stats.g_lane[lane].issue_update &&
        (u_stats.g_lane[lane].in_rule_r == watch);
    assign shadow_next = add_hit(shadow, u_stats.g_lane[lane].in_length_r);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        {shadow_flags_r, shadow_bytes_r, shadow_packets_r} <= '0;
      end else if (update_watch) begin
        {shadow_flags_r, shadow_bytes_r, shadow_packets_r} <= shadow_next;
      end else if (snap_watch) begin
        {shadow_flags_r, shadow_bytes_r, shadow_packets_r} <= '0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        watch1_r <= 1'b0;
        watch2_r <= 1'b0;
      end else begin
        watch1_r <= update_watch || snap_watch;
        watch2_r <= watch1_r;
      end
      expected1_r <= shadow;
      expected2_r <= expected1_r;
    end

    assign lane_shadow[lane] = shadow;
    assign lane_forward_ok[lane] = !watch2_r || u_stats.g_lane[lane].current == expected2_r;
  end

  // every snapshot of the watched rule returns the lanes' rows added up
  logic [COUNTER_W-1:0] snap_sum;
  logic snap_expected_r;
  logic [COUNTER_W-1:0] snap_value_r;
  logic [LANES-1:0] snap_lanes_r;

  always_comb begin
    snap_sum = lane_shadow[0];
    for (int lane = 1; lane < LANES; lane++) snap_sum = add_rows(snap_sum, lane_shadow[lane]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_expected_r <= 1'b0;
    end else begin
      if (snap_watch) snap_expected_r <= 1'b1;
      else if (i_snap) snap_expected_r <= 1'b0;
    end
    if (snap_watch) begin
      snap_value_r <= snap_sum;
      for (int lane = 0; lane < LANES; lane++) snap_lanes_r[lane] <= lane_shadow[lane] != '0;
    end
  end

  logic snapshot_seen;

  assign snapshot_seen = snap_expected_r && snap_valid;

  a_forward_current :
  assert property (@(posedge i_clk) !i_rst_n || &lane_forward_ok);

  a_snapshot_counts :
  assert property (@(posedge i_clk) !(i_rst_n && snapshot_seen) ||
      {snap_flags, snap_bytes, snap_packets} == snap_value_r);

  // a snapshot that took increments forwarded at every distance
  c_snapshot_after_burst :
  cover property (@(posedge i_clk) i_rst_n && snapshot_seen && snap_packets >= PACKET_W'(3) &&
      !snap_flags[0]);

  c_saturated_snapshot :
  cover property (@(posedge i_clk) i_rst_n && snapshot_seen && snap_flags == 2'b11);

  // a snapshot with counts from every lane
  c_every_lane_snapshot :
  cover property (@(posedge i_clk) i_rst_n && snapshot_seen && snap_lanes_r == '1 &&
      snap_packets >= PACKET_W'(LANES + 1));

`ifndef FORMAL
  // the input rules, and the same checks for every rule at once in implication form
  a_hit_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid != '0 |-> init_done);

  a_snap_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_snap |-> !snap_busy);

  a_watch_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> $stable(i_watch));

  for (genvar rule = 0; rule < RULES; rule++) begin : g_rule
    logic rule_snap;
    logic rule_snap_expected_r;
    logic [COUNTER_W-1:0] rule_shadow[LANES];
    logic [COUNTER_W-1:0] rule_sum;
    logic [COUNTER_W-1:0] rule_snap_value_r;

    assign rule_snap = u_stats.issue_snap && (u_stats.snap_rule_r == RULE_BITS'(rule));

    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      logic [COUNTER_W-1:0] rule_shadow_r;
      logic [COUNTER_W-1:0] rule_expected1_r;
      logic [COUNTER_W-1:0] rule_expected2_r;
      logic rule_update;
      logic rule1_r;
      logic rule2_r;

      assign rule_update = u_stats.g_lane[lane].issue_update &&
          (u_stats.g_lane[lane].in_rule_r == RULE_BITS'(rule));

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          rule_shadow_r <= '0;
          rule1_r <= 1'b0;
          rule2_r <= 1'b0;
        end else begin
          if (rule_update)
            rule_shadow_r <= add_hit(rule_shadow_r, u_stats.g_lane[lane].in_length_r);
          else if (rule_snap) rule_shadow_r <= '0;
          rule1_r <= rule_update || rule_snap;
          rule2_r <= rule1_r;
        end
        rule_expected1_r <= rule_shadow_r;
        rule_expected2_r <= rule_expected1_r;
      end

      assign rule_shadow[lane] = rule_shadow_r;

      a_rule_forward :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          rule2_r |-> u_stats.g_lane[lane].current == rule_expected2_r);
    end

    always_comb begin
      rule_sum = rule_shadow[0];
      for (int lane = 1; lane < LANES; lane++) rule_sum = add_rows(rule_sum, rule_shadow[lane]);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        rule_snap_expected_r <= 1'b0;
      end else begin
        if (rule_snap) rule_snap_expected_r <= 1'b1;
        else if (i_snap) rule_snap_expected_r <= 1'b0;
      end
      if (rule_snap) rule_snap_value_r <= rule_sum;
    end

    a_rule_snapshot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        rule_snap_expected_r && snap_valid |->
        {snap_flags, snap_bytes, snap_packets} == rule_snap_value_r);
  end
`endif

endmodule
