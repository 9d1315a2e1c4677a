module sk_stats
  import sk_pkg::*;
#(
    parameter int RULES = 32768,
    parameter int LANES = 1,
    parameter int PACKET_W = 32,
    parameter int BYTE_W = 40
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    output logic                         o_init_done,
    input  stats_event_t                 i_stats       [LANES],
    input  logic                         i_snap,
    // rule IDs wrap at RULES, so small builds drop the upper bits
    // verilator lint_off UNUSEDSIGNAL
    input  logic         [RULE_ID_W-1:0] i_snap_rule,
    // verilator lint_on UNUSEDSIGNAL
    output logic                         o_snap_busy,
    output logic                         o_snap_valid,
    output logic         [ PACKET_W-1:0] o_snap_packets,
    output logic         [   BYTE_W-1:0] o_snap_bytes,
    output logic         [          1:0] o_snap_flags,
    output logic                         o_saturated
);

  localparam int RULE_BITS = $clog2(RULES);
  localparam int FLAGS_W = 2;
  localparam int FLAG_PACKETS = 0;
  localparam int FLAG_BYTES = 1;
  localparam int COUNTER_W = FLAGS_W + BYTE_W + PACKET_W;
  localparam int LENGTH_W = 16;
  localparam int SUM_W = ((BYTE_W > LENGTH_W) ? BYTE_W : LENGTH_W) + 1;
  localparam logic [SUM_W-1:0] LENGTH_MASK = (SUM_W'(1) << LENGTH_W) - 1'b1;
  localparam int FORWARDS = 3;
  localparam logic [RULE_BITS-1:0] LAST_RULE = RULE_BITS'(RULES - 1);
  localparam logic [PACKET_W-1:0] PACKET_MAX = '1;
  localparam logic [BYTE_W-1:0] BYTE_MAX = '1;
  localparam int TILE_ROWS = sk_pkg::ram_tile_rows(RULES, COUNTER_W, sk_pkg::RAM_1R1W);
  localparam int TILE_LOG = $clog2(sk_pkg::ram_tile_depth(RULES, COUNTER_W, sk_pkg::RAM_1R1W));
  localparam int TILE_ADDR_W = sk_pkg::ram_tile_addr_w(RULES, COUNTER_W, sk_pkg::RAM_1R1W);
  localparam int GROUPS = sk_pkg::ram_groups(RULES, COUNTER_W, sk_pkg::RAM_1R1W);
  localparam int ROW_GROUPS = GROUPS / TILE_ROWS;

  function automatic logic [TILE_ROWS-1:0] tile_row_enable(logic [RULE_BITS-1:0] rule);
    logic [TILE_ROWS-1:0] enable;
    enable = '0;
    enable[32'(rule)>>TILE_LOG] = 1'b1;
    return enable;
  endfunction

  // one update or clear of a counter row
  typedef struct packed {
    logic [FLAGS_W-1:0]   new_flags;
    logic [COUNTER_W-1:0] row;
  } counted_t;

  function automatic counted_t count(logic [COUNTER_W-1:0] current, logic [LENGTH_W-1:0] length,
                                     logic snap);
    logic [PACKET_W-1:0] current_packets;
    logic [BYTE_W-1:0] current_bytes;
    logic [FLAGS_W-1:0] current_flags;
    logic packet_full;
    logic [SUM_W-1:0] low_sum;
    logic [SUM_W-1:0] high;
    logic [SUM_W-1:0] byte_sum;
    logic byte_over;
    logic [FLAGS_W-1:0] next_flags;
    logic [COUNTER_W-1:0] next_row;

    current_packets = current[0+:PACKET_W];
    current_bytes = current[PACKET_W+:BYTE_W];
    current_flags = current[PACKET_W+BYTE_W+:FLAGS_W];

    packet_full = (current_packets == PACKET_MAX);
    // The length is LENGTH_W bits wide, so above those bits the sum is the
    // count or the count plus one, both ready before the carry out of the
    // low bits, which alone arrives late.
    low_sum = (SUM_W'(current_bytes) & LENGTH_MASK) + SUM_W'(length);
    high = SUM_W'(current_bytes >> LENGTH_W);
    byte_sum = ((low_sum[LENGTH_W] ? high + 1'b1 : high) << LENGTH_W) | (low_sum & LENGTH_MASK);
    byte_over = (byte_sum > SUM_W'(BYTE_MAX));

    next_flags = current_flags;
    next_flags[FLAG_PACKETS] = current_flags[FLAG_PACKETS] || packet_full;
    next_flags[FLAG_BYTES] = current_flags[FLAG_BYTES] || byte_over;

    next_row = '0;
    if (!snap) begin
      next_row[0+:PACKET_W] = packet_full ? PACKET_MAX : current_packets + 1'b1;
      next_row[PACKET_W+:BYTE_W] = byte_over ? BYTE_MAX : byte_sum[BYTE_W-1:0];
      next_row[PACKET_W+BYTE_W+:FLAGS_W] = next_flags;
    end
    return '{new_flags: next_flags & ~current_flags, row: next_row};
  endfunction

  // initialization sweep, shared by the memories of every lane
  logic init_done_r;
  logic [RULE_BITS-1:0] init_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_row_r  <= '0;
    end else if (!init_done_r) begin
      init_done_r <= (init_row_r == LAST_RULE);
      init_row_r  <= init_row_r + 1'b1;
    end
  end

  assign o_init_done = init_done_r;

  // what every lane reports to the shared snapshot logic
  logic [LANES-1:0] lane_update;
  logic [LANES-1:0] lane_update_nxt;
  logic [LANES-1:0] lane_snap1;
  logic [LANES-1:0] lane_snap2;
  logic [LANES-1:0] lane_saturated;
  logic [PACKET_W-1:0] lane_packets[LANES];
  logic [BYTE_W-1:0] lane_bytes[LANES];
  logic [FLAGS_W-1:0] lane_flags[LANES];

  // snapshot request waits for a cycle in which no lane updates
  logic snap_pending_r;
  logic [RULE_BITS-1:0] snap_rule_r;
  logic issue_snap;

  assign issue_snap = snap_pending_r && init_done_r && !(|lane_update);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_pending_r <= 1'b0;
      snap_rule_r <= '0;
    end else if (i_snap) begin
      snap_pending_r <= 1'b1;
      snap_rule_r <= i_snap_rule[RULE_BITS-1:0];
    end else if (issue_snap) begin
      snap_pending_r <= 1'b0;
    end
  end

  // Reads and writes of the next cycle are decided a cycle ahead, and each
  // tile row of every lane's memory takes its enables and addresses from flops
  // of its own. The write data are shared by the tiles of a column.
  logic init_done_nxt;
  logic snap_pending_nxt;
  logic [RULE_BITS-1:0] snap_rule_nxt;
  logic issue_snap_nxt;

  always_comb begin
    init_done_nxt = init_done_r || (init_row_r == LAST_RULE);
    snap_pending_nxt = i_snap || (snap_pending_r && !issue_snap);
    snap_rule_nxt = i_snap ? i_snap_rule[RULE_BITS-1:0] : snap_rule_r;
    issue_snap_nxt = snap_pending_nxt && init_done_nxt && !(|lane_update_nxt);
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane

    // input register
    logic in_valid_r;
    logic [RULE_BITS-1:0] in_rule_r;
    logic [LENGTH_W-1:0] in_length_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) in_valid_r <= 1'b0;
      else in_valid_r <= i_stats[lane].valid && init_done_r;
    end

    always_ff @(posedge i_clk) begin
      if (i_stats[lane].valid) begin
        in_rule_r   <= i_stats[lane].rule_id[RULE_BITS-1:0];
        in_length_r <= i_stats[lane].frame_length;
      end
    end

    logic issue_update;
    logic issue;
    logic [RULE_BITS-1:0] issue_rule;

    assign issue_update = in_valid_r;
    assign issue = issue_update || issue_snap;
    assign issue_rule = in_valid_r ? in_rule_r : snap_rule_r;
    assign lane_update[lane] = in_valid_r;

    // counter ram
    logic ram_we;
    logic [RULE_BITS-1:0] ram_waddr;
    logic [COUNTER_W-1:0] ram_wdata;
    logic [COUNTER_W-1:0] ram_rdata;

    logic s2_valid_r;
    logic [RULE_BITS-1:0] s2_rule_r;
    logic s3_valid_r;
    logic [RULE_BITS-1:0] s3_rule_r;
    logic [COUNTER_W-1:0] s3_row_r;
    logic s3_saturated_r;

    assign ram_we = !init_done_r || s3_valid_r;
    assign ram_waddr = init_done_r ? s3_rule_r : init_row_r;
    assign ram_wdata = init_done_r ? s3_row_r : '0;

    logic in_valid_nxt;
    logic [RULE_BITS-1:0] in_rule_nxt;
    logic issue_nxt;
    logic [RULE_BITS-1:0] issue_rule_nxt;
    logic write_nxt;
    logic [RULE_BITS-1:0] write_rule_nxt;
    logic [TILE_ROWS-1:0] read_rows_nxt;
    logic [TILE_ROWS-1:0] write_rows_nxt;

    assign in_valid_nxt = i_stats[lane].valid && init_done_r;
    assign in_rule_nxt = i_stats[lane].valid ? i_stats[lane].rule_id[RULE_BITS-1:0] : in_rule_r;
    assign lane_update_nxt[lane] = in_valid_nxt;

    always_comb begin
      issue_nxt = in_valid_nxt || issue_snap_nxt;
      issue_rule_nxt = in_valid_nxt ? in_rule_nxt : snap_rule_nxt;
      write_nxt = !init_done_nxt || s2_valid_r;
      if (!init_done_nxt) write_rule_nxt = init_row_r + 1'b1;
      else if (s2_valid_r) write_rule_nxt = s2_rule_r;
      else write_rule_nxt = s3_rule_r;
      read_rows_nxt  = tile_row_enable(issue_rule_nxt);
      write_rows_nxt = tile_row_enable(write_rule_nxt);
    end

    logic [GROUPS-1:0] ram_read_r;
    logic [GROUPS-1:0][TILE_ADDR_W-1:0] ram_raddr_r;
    logic [GROUPS-1:0] ram_write_r;
    logic [GROUPS-1:0][TILE_ADDR_W-1:0] ram_waddr_r;

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      localparam int ROW = group / ROW_GROUPS;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          ram_read_r[group]  <= 1'b0;
          ram_raddr_r[group] <= '0;
          ram_write_r[group] <= (ROW == 0);
          ram_waddr_r[group] <= '0;
        end else begin
          ram_read_r[group]  <= issue_nxt && read_rows_nxt[ROW];
          ram_write_r[group] <= write_nxt && write_rows_nxt[ROW];
          if (read_rows_nxt[ROW]) ram_raddr_r[group] <= TILE_ADDR_W'(issue_rule_nxt);
          if (write_rows_nxt[ROW]) ram_waddr_r[group] <= TILE_ADDR_W'(write_rule_nxt);
        end
      end
    end

    sk_ram_1r1w #(
        .DEPTH(RULES),
        .WIDTH(COUNTER_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (ram_read_r),
        .i_raddr(ram_raddr_r),
        .o_rdata(ram_rdata),
        .i_we   (ram_write_r),
        .i_waddr(ram_waddr_r),
        .i_wdata(ram_wdata)
    );

    // stage 1: read, and compare with every write the read cannot see
    logic s1_valid_r;
    logic s1_snap_r;
    logic [RULE_BITS-1:0] s1_rule_r;
    logic [LENGTH_W-1:0] s1_length_r;

    logic s2_snap_r;
    logic [LENGTH_W-1:0] s2_length_r;
    logic [COUNTER_W-1:0] s2_stored_r;
    logic [FORWARDS-1:0] s2_forward_r;

    logic written1_valid_r;
    logic [RULE_BITS-1:0] written1_rule_r;
    logic [COUNTER_W-1:0] written1_row_r;
    logic [COUNTER_W-1:0] written2_row_r;

    logic [FORWARDS-1:0] forward;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        s1_valid_r <= 1'b0;
        s1_snap_r  <= 1'b0;
      end else begin
        s1_valid_r <= issue;
        s1_snap_r  <= issue_snap;
      end
    end

    always_ff @(posedge i_clk) begin
      if (issue) begin
        s1_rule_r   <= issue_rule;
        s1_length_r <= in_length_r;
      end
    end

    // a read returns the row as it was before the three writes that follow it
    assign forward[0] = s2_valid_r && (s2_rule_r == s1_rule_r);
    assign forward[1] = s3_valid_r && (s3_rule_r == s1_rule_r);
    assign forward[2] = written1_valid_r && (written1_rule_r == s1_rule_r);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        s2_valid_r <= 1'b0;
        s2_snap_r <= 1'b0;
        s2_forward_r <= '0;
      end else begin
        s2_valid_r <= s1_valid_r;
        s2_snap_r <= s1_snap_r;
        s2_forward_r <= s1_valid_r ? forward : '0;
      end
    end

    // the ram output goes straight into a flop, because the tile read mux sits behind it
    always_ff @(posedge i_clk) begin
      if (s1_valid_r) begin
        s2_rule_r   <= s1_rule_r;
        s2_length_r <= s1_length_r;
        s2_stored_r <= ram_rdata;
      end
    end

    // stage 2: newest value, then add or clear
    logic [COUNTER_W-1:0] current;
    counted_t counted;

    always_comb begin
      if (s2_forward_r[0]) current = s3_row_r;
      else if (s2_forward_r[1]) current = written1_row_r;
      else if (s2_forward_r[2]) current = written2_row_r;
      else current = s2_stored_r;
    end

    // Every source is counted by itself and the newest count is chosen last,
    // so the forward select does not stand in front of the adder.
    always_comb begin
      if (s2_forward_r[0]) counted = count(s3_row_r, s2_length_r, s2_snap_r);
      else if (s2_forward_r[1]) counted = count(written1_row_r, s2_length_r, s2_snap_r);
      else if (s2_forward_r[2]) counted = count(written2_row_r, s2_length_r, s2_snap_r);
      else counted = count(s2_stored_r, s2_length_r, s2_snap_r);
    end

    assign lane_snap1[lane]   = s1_valid_r && s1_snap_r;
    assign lane_snap2[lane]   = s2_valid_r && s2_snap_r;
    assign lane_packets[lane] = current[0+:PACKET_W];
    assign lane_bytes[lane]   = current[PACKET_W+:BYTE_W];
    assign lane_flags[lane]   = current[PACKET_W+BYTE_W+:FLAGS_W];

    // stage 3: write back
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        s3_valid_r <= 1'b0;
        s3_saturated_r <= 1'b0;
        written1_valid_r <= 1'b0;
      end else begin
        s3_valid_r <= s2_valid_r;
        s3_saturated_r <= s2_valid_r && !s2_snap_r && (|counted.new_flags);
        written1_valid_r <= s3_valid_r;
      end
    end

    always_ff @(posedge i_clk) begin
      if (s2_valid_r) begin
        s3_rule_r <= s2_rule_r;
        s3_row_r  <= counted.row;
      end
      if (s3_valid_r) begin
        written1_rule_r <= s3_rule_r;
        written1_row_r  <= s3_row_r;
      end
      if (written1_valid_r) written2_row_r <= written1_row_r;
    end

    assign lane_saturated[lane] = s3_saturated_r;

  end

  assign o_saturated = |lane_saturated;

  // Every lane reads and clears the row in the same cycle. With more than one
  // lane the forwarded values are registered first and added in the next
  // cycle, so the adders never follow the forwarding multiplexers of memories
  // placed apart.
  logic snap_done;
  logic snap_sum_busy;
  logic [PACKET_W-1:0] snap_packets;
  logic [BYTE_W-1:0] snap_bytes;
  logic [FLAGS_W-1:0] snap_flags;

  if (LANES == 1) begin : g_snap_one

    assign snap_done = lane_snap2[0];
    assign snap_sum_busy = 1'b0;
    assign snap_packets = lane_packets[0];
    assign snap_bytes = lane_bytes[0];
    assign snap_flags = lane_flags[0];

  end else begin : g_snap_sum

    localparam int PACKET_SUM_W = PACKET_W + $clog2(LANES);
    localparam int BYTE_SUM_W = BYTE_W + $clog2(LANES);

    logic sum_valid_r;
    logic [PACKET_W-1:0] held_packets_r[LANES];
    logic [BYTE_W-1:0] held_bytes_r[LANES];
    logic [FLAGS_W-1:0] held_flags_r[LANES];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) sum_valid_r <= 1'b0;
      else sum_valid_r <= lane_snap2[0];
    end

    always_ff @(posedge i_clk) begin
      if (lane_snap2[0]) begin
        held_packets_r <= lane_packets;
        held_bytes_r   <= lane_bytes;
        held_flags_r   <= lane_flags;
      end
    end

    // A sum stops at its counter's maximum and sets the flag when it passes it,
    // as one lane's counter does.
    logic [PACKET_SUM_W-1:0] packet_sum;
    logic [BYTE_SUM_W-1:0] byte_sum;
    logic [FLAGS_W-1:0] any_flags;
    logic packet_full;
    logic byte_full;

    always_comb begin
      packet_sum = '0;
      any_flags  = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        packet_sum += PACKET_SUM_W'(held_packets_r[lane]);
        any_flags |= held_flags_r[lane];
      end
    end

    // The byte sum is added in two halves, the upper one once for every carry
    // that the lower half can pass up, because synthesis built one carry chain
    // over all 41 bits that missed the clock.
    localparam int CARRY_W = $clog2(LANES);
    localparam int LOW_W = BYTE_W / 2;
    localparam int HIGH_W = BYTE_W - LOW_W;

    logic [ LOW_W+CARRY_W-1:0] low_sum;
    logic [HIGH_W+CARRY_W-1:0] high_sum[LANES];

    always_comb begin
      low_sum = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        low_sum += (LOW_W + CARRY_W)'(held_bytes_r[lane][LOW_W-1:0]);
      end
      for (int carry = 0; carry < LANES; carry++) begin
        high_sum[carry] = (HIGH_W + CARRY_W)'(carry);
        for (int lane = 0; lane < LANES; lane++) begin
          high_sum[carry] += (HIGH_W + CARRY_W)'(held_bytes_r[lane][BYTE_W-1:LOW_W]);
        end
      end
    end

    assign byte_sum = {high_sum[low_sum[LOW_W+:CARRY_W]], low_sum[LOW_W-1:0]};

    assign packet_full = (packet_sum > PACKET_SUM_W'(PACKET_MAX));
    assign byte_full = (byte_sum > BYTE_SUM_W'(BYTE_MAX));

    assign snap_done = sum_valid_r;
    assign snap_sum_busy = sum_valid_r;
    assign snap_packets = packet_full ? PACKET_MAX : packet_sum[PACKET_W-1:0];
    assign snap_bytes = byte_full ? BYTE_MAX : byte_sum[BYTE_W-1:0];

    always_comb begin
      snap_flags = any_flags;
      snap_flags[FLAG_PACKETS] = any_flags[FLAG_PACKETS] || packet_full;
      snap_flags[FLAG_BYTES] = any_flags[FLAG_BYTES] || byte_full;
    end

  end

  // snapshot registers
  logic snap_valid_r;
  logic [PACKET_W-1:0] snap_packets_r;
  logic [BYTE_W-1:0] snap_bytes_r;
  logic [FLAGS_W-1:0] snap_flags_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      snap_valid_r   <= 1'b0;
      snap_packets_r <= '0;
      snap_bytes_r   <= '0;
      snap_flags_r   <= '0;
    end else if (snap_done) begin
      snap_valid_r   <= 1'b1;
      snap_packets_r <= snap_packets;
      snap_bytes_r   <= snap_bytes;
      snap_flags_r   <= snap_flags;
    end else if (i_snap) begin
      snap_valid_r <= 1'b0;
    end
  end

  assign o_snap_busy = snap_pending_r || lane_snap1[0] || lane_snap2[0] || snap_sum_busy;
  assign o_snap_valid = snap_valid_r;
  assign o_snap_packets = snap_packets_r;
  assign o_snap_bytes = snap_bytes_r;
  assign o_snap_flags = snap_flags_r;

  if (RULES < 2 || RULES != (1 << RULE_BITS)) begin : g_rules_check
    $error("statistics need a power-of-two rule count, not %0d", RULES);
  end

  if (RULE_BITS > RULE_ID_W) begin : g_rule_id_check
    $error("%0d rules do not fit a %0d-bit rule ID", RULES, RULE_ID_W);
  end

  if (LANES < 1 || LANES > 2) begin : g_lanes_check
    $error("statistics take 1 or 2 lanes, not %0d", LANES);
  end

`ifndef SYNTHESIS
  // counters of every lane in the order operations enter the pipelines
  logic [LANES-1:0] forward_ok;
  logic [COUNTER_W-1:0] shadow_at_snap[LANES];
  logic [COUNTER_W-1:0] expected_snap_r;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_shadow
    logic [COUNTER_W-1:0] shadow_r[RULES];
    logic [COUNTER_W-1:0] shadow_next;
    logic [COUNTER_W-1:0] expected1_r;
    logic [COUNTER_W-1:0] expected2_r;

    always_comb begin
      longint unsigned packets;
      longint unsigned bytes;
      logic [FLAGS_W-1:0] flags;
      packets = longint'(shadow_r[g_lane[lane].in_rule_r][0+:PACKET_W]) + 1;
      bytes = longint'(shadow_r[g_lane[lane].in_rule_r][PACKET_W+:BYTE_W]) +
          longint'(g_lane[lane].in_length_r);
      flags = shadow_r[g_lane[lane].in_rule_r][PACKET_W+BYTE_W+:FLAGS_W];
      if (packets > longint'(PACKET_MAX)) begin
        packets = longint'(PACKET_MAX);
        flags[FLAG_PACKETS] = 1'b1;
      end
      if (bytes > longint'(BYTE_MAX)) begin
        bytes = longint'(BYTE_MAX);
        flags[FLAG_BYTES] = 1'b1;
      end
      shadow_next = {flags, BYTE_W'(bytes), PACKET_W'(packets)};
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        for (int rule = 0; rule < RULES; rule++) shadow_r[rule] <= '0;
      end else if (g_lane[lane].issue_update) begin
        shadow_r[g_lane[lane].in_rule_r] <= shadow_next;
      end else if (issue_snap) begin
        shadow_r[snap_rule_r] <= '0;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        expected1_r <= '0;
        expected2_r <= '0;
      end else begin
        if (g_lane[lane].issue) expected1_r <= shadow_r[g_lane[lane].issue_rule];
        if (g_lane[lane].s1_valid_r) expected2_r <= expected1_r;
      end
    end

    assign forward_ok[lane] = !g_lane[lane].s2_valid_r || g_lane[lane].current == expected2_r;
    assign shadow_at_snap[lane] = shadow_r[snap_rule_r];

    // the flops of each tile row follow the reads and writes of the cycle
    logic [TILE_ROWS-1:0] read_rows;
    logic [TILE_ROWS-1:0] write_rows;

    assign read_rows  = g_lane[lane].issue ? tile_row_enable(g_lane[lane].issue_rule) : '0;
    assign write_rows = g_lane[lane].ram_we ? tile_row_enable(g_lane[lane].ram_waddr) : '0;

    for (genvar group = 0; group < GROUPS; group++) begin : g_group_check
      localparam int ROW = group / ROW_GROUPS;

      a_read_flops :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          g_lane[lane].ram_read_r[group] == read_rows[ROW] &&
          (!g_lane[lane].ram_read_r[group] ||
           g_lane[lane].ram_raddr_r[group] == TILE_ADDR_W'(g_lane[lane].issue_rule)));

      a_write_flops :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          g_lane[lane].ram_write_r[group] == write_rows[ROW] &&
          (!g_lane[lane].ram_write_r[group] ||
           g_lane[lane].ram_waddr_r[group] == TILE_ADDR_W'(g_lane[lane].ram_waddr)));
    end
  end

  // the lanes' rows added up, each sum at most its maximum, a flag set by any lane or by a
  // sum past the maximum
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      expected_snap_r <= '0;
    end else if (issue_snap) begin
      longint unsigned packets;
      longint unsigned bytes;
      logic [FLAGS_W-1:0] flags;
      packets = 0;
      bytes   = 0;
      flags   = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        packets += longint'(shadow_at_snap[lane][0+:PACKET_W]);
        bytes += longint'(shadow_at_snap[lane][PACKET_W+:BYTE_W]);
        flags |= shadow_at_snap[lane][PACKET_W+BYTE_W+:FLAGS_W];
      end
      if (LANES > 1 && packets > longint'(PACKET_MAX)) begin
        packets = longint'(PACKET_MAX);
        flags[FLAG_PACKETS] = 1'b1;
      end
      if (LANES > 1 && bytes > longint'(BYTE_MAX)) begin
        bytes = longint'(BYTE_MAX);
        flags[FLAG_BYTES] = 1'b1;
      end
      expected_snap_r <= {flags, BYTE_W'(bytes), PACKET_W'(packets)};
    end
  end

  logic [LANES-1:0] lane_valid_in;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) lane_valid_in[lane] = i_stats[lane].valid;
  end

  default clocking @(posedge i_clk);
  endclocking

  a_update_after_init :
  assert property (disable iff (!i_rst_n) |lane_valid_in |-> init_done_r);

  a_snap_when_idle :
  assert property (disable iff (!i_rst_n) i_snap |-> !o_snap_busy);

  a_one_snapshot :
  assert property (disable iff (!i_rst_n) $onehot0(
      {snap_pending_r, lane_snap1[0], lane_snap2[0], snap_sum_busy}
  ));

  // a snapshot reads and clears every lane's row in the same cycle, in a cycle without updates
  a_snap_every_lane :
  assert property (disable iff (!i_rst_n) (lane_snap1 == '0 || lane_snap1 == '1) &&
      (lane_snap2 == '0 || lane_snap2 == '1));

  a_snap_alone :
  assert property (disable iff (!i_rst_n) issue_snap |-> lane_update == '0);

  a_forward_current :
  assert property (disable iff (!i_rst_n) &forward_ok);

  a_snapshot_counts :
  assert property (disable iff (!i_rst_n) i_rst_n && snap_done |=> o_snap_valid && {
      o_snap_flags, o_snap_bytes, o_snap_packets} == expected_snap_r);

  a_init_done_held :
  assert property (disable iff (!i_rst_n) i_rst_n && o_init_done |=> o_init_done);
`endif

endmodule
