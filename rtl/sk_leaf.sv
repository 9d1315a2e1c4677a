module sk_leaf
  import sk_pkg::*;
#(
    parameter int                  LEAF_SIZE   = 8,
    parameter int                  DEPTH       = 2048,
    parameter logic [MEM_ID_W-1:0] MEM_ID_BASE = MEM_ID_W'(LOCAL_LEAF0),
    parameter int                  LANE        = 0,
    parameter int                  IMAGE_DEPTH = 1
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    // only some fields of the key line are read here
    // verilator lint_off UNUSEDSIGNAL
    input  line_t        i_line_address,
    input  line_t        i_line_match,
    // verilator lint_on UNUSEDSIGNAL
    input  pointer_t     i_pointer,
    input  logic         i_next_lookup,
    input  level_e       i_next_level,
    input  logic         i_error,
    output tree_result_t o_result,
    input  mnt_cmd_t     i_mnt_cmd,
    output mnt_status_t  o_mnt_status  [LEAF_SIZE],
    output ecc_report_t  o_report      [LEAF_SIZE],
    output logic         o_init_done
);

  localparam int ROW_BITS = $clog2(DEPTH);
  localparam int COLUMN_BITS = $clog2(LEAF_SIZE);
  localparam int COUNT_W = $bits(i_pointer.count);

  // address stage
  logic                   act;
  logic [    COUNT_W-1:0] count;
  logic [COLUMN_BITS-1:0] first_column;
  logic [   ROW_BITS-1:0] first_row;
  logic [  LEAF_SIZE-1:0] column_read;
  logic [   ROW_BITS-1:0] column_row   [LEAF_SIZE];

  assign act = i_line_address.valid && !i_line_address.bad_key && (i_pointer.level == LEVEL_LEAF);
  assign count = (i_pointer.count > COUNT_W'(LEAF_SIZE)) ? COUNT_W'(LEAF_SIZE) : i_pointer.count;
  assign first_column = i_pointer.address[COLUMN_BITS-1:0];
  assign first_row = i_pointer.address[COLUMN_BITS+:ROW_BITS];

  // a column left of the first slot holds the leaf's tail in the next row
  for (genvar column = 0; column < LEAF_SIZE; column++) begin : g_address
    localparam logic [COLUMN_BITS-1:0] COLUMN = COLUMN_BITS'(column);
    logic [COLUMN_BITS-1:0] offset;

    assign offset = COLUMN - first_column;
    assign column_read[column] = act && (COUNT_W'(offset) < count);
    if (column == LEAF_SIZE - 1) begin : g_last
      assign column_row[column] = first_row;
    end else begin : g_wrap
      assign column_row[column] = first_row + ROW_BITS'(COLUMN < first_column);
    end
  end

  // A key's next read takes the free cycle of every column, whatever
  // the leaf's first slot and count, to keep the column decode off the split
  // compare path. The slot left free by admission still reaches every column.
  logic act_next;

  assign act_next = i_next_lookup && (i_next_level == LEVEL_LEAF);

  // memories
  logic [LEAF_DATA_W-1:0] rdata                [LEAF_SIZE];
  logic [  LEAF_SIZE-1:0] column_uncorrectable;
  logic [  LEAF_SIZE-1:0] column_init_done;

  for (genvar column = 0; column < LEAF_SIZE; column++) begin : g_column
    sk_tree_mem #(
        .DEPTH(DEPTH),
        .DATA_W(LEAF_DATA_W),
        .MEM_ID(MEM_ID_BASE + MEM_ID_W'(column)),
        .LANE(LANE),
        .IMAGE_DEPTH(IMAGE_DEPTH)
    ) u_mem (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .o_init_done        (column_init_done[column]),
        .i_key_re           (column_read[column]),
        .i_key_re_next      (act_next),
        .i_key_row          (column_row[column]),
        .o_key_rdata        (rdata[column]),
        .o_key_uncorrectable(column_uncorrectable[column]),
        .i_mnt_cmd          (i_mnt_cmd),
        .o_mnt_status       (o_mnt_status[column]),
        .o_report           (o_report[column])
    );
  end

  assign o_init_done = &column_init_done;

  // read stage
  logic [LEAF_SIZE-1:0] column_read_r;
  logic                 error_read_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      column_read_r <= '0;
      error_read_r  <= 1'b0;
    end else begin
      column_read_r <= column_read;
      error_read_r  <= i_error;
    end
  end

  // match stage
  logic       [LEAF_SIZE-1:0] column_valid_match_r;
  logic                       error_match_r;
  leaf_slot_t                 slot_match_r         [LEAF_SIZE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      column_valid_match_r <= '0;
      error_match_r        <= 1'b0;
    end else begin
      column_valid_match_r <= column_read_r;
      error_match_r        <= error_read_r || (|column_uncorrectable);
    end
  end

  for (genvar column = 0; column < LEAF_SIZE; column++) begin : g_slot
    always_ff @(posedge i_clk) begin
      if (column_read_r[column]) slot_match_r[column] <= leaf_slot_t'(rdata[column]);
    end
  end

  logic         [LEAF_SIZE-1:0] rule_match;
  tree_result_t                 candidate_nxt[LEAF_SIZE];
  tree_result_t                 candidate_r  [LEAF_SIZE];
  logic                         error_r;

  for (genvar column = 0; column < LEAF_SIZE; column++) begin : g_match
    sk_rule_match u_match (
        .i_key  (i_line_match.key),
        .i_rule (slot_match_r[column].rule),
        .o_match(rule_match[column])
    );

    always_comb begin
      candidate_nxt[column] = '0;
      candidate_nxt[column].hit = column_valid_match_r[column] && slot_match_r[column].valid &&
          rule_match[column];
      candidate_nxt[column].prio = slot_match_r[column].rule.prio;
      candidate_nxt[column].rule_id = slot_match_r[column].rule.rule_id;
      candidate_nxt[column].action_index = slot_match_r[column].action_index;
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) candidate_r[column].hit <= 1'b0;
      else candidate_r[column].hit <= candidate_nxt[column].hit;
    end

    always_ff @(posedge i_clk) begin
      candidate_r[column].uncorrectable <= 1'b0;
      candidate_r[column].prio <= candidate_nxt[column].prio;
      candidate_r[column].rule_id <= candidate_nxt[column].rule_id;
      candidate_r[column].action_index <= candidate_nxt[column].action_index;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) error_r <= 1'b0;
    else error_r <= error_match_r;
  end

  // best of the columns
  sk_leaf_best #(
      .LEAF_SIZE(LEAF_SIZE)
  ) u_best (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_candidate(candidate_r),
      .i_error    (error_r),
      .o_result   (o_result)
  );

  if (COLUMN_BITS + ROW_BITS > ROW_W) begin : g_slot_check
    $error("%0d leaf slots cannot be named by a pointer", LEAF_SIZE * DEPTH);
  end

  if (LEAF_SIZE != 4 && LEAF_SIZE != 8) begin : g_size_check
    $error("leaf size %0d is neither 4 nor 8", LEAF_SIZE);
  end

`ifndef SYNTHESIS
  a_read_needs_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      |column_read |-> i_line_address.valid && !i_line_address.bad_key);

  a_same_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && (|column_read) |-> ##2 i_line_match.valid && !i_line_match.bad_key);

  a_error_stops_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_error && i_line_address.valid |-> i_pointer.level == LEVEL_NONE);

  a_next_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && act_next |=> act);

  a_read_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      column_read
  ) == (act ? 32'(count) : 0));

  a_error_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_error |-> ##5 o_result.uncorrectable && !o_result.hit);

  a_hit_needs_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) && $past(
      i_rst_n, 3
  ) && $past(
      i_rst_n, 4
  ) && $past(
      i_rst_n, 5
  ) && o_result.hit |-> $past(
      |column_read, 5
  ) && $past(
      act, 5
  ));

  for (genvar column = 0; column < LEAF_SIZE; column++) begin : g_report_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_report[column].valid |-> column_valid_match_r[column]);
  end
`endif

endmodule
