module sk_scrub
  import sk_pkg::*;
#(
    parameter  int TREES     = 4,
    parameter  int LEAF_SIZE = 8,
    parameter  int RULES     = 32768,
    parameter  int LANES     = 1,
    localparam int MEMS      = MNT_MEMS
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_enable,
    input  logic        [        15:0] i_interval,
    output logic        [        31:0] o_passes,
    // landed reports belong to the image credits of the head
    // verilator lint_off UNUSEDSIGNAL
    input  mnt_joined_t                i_mnt_status   [MEMS],
    // verilator lint_on UNUSEDSIGNAL
    output scrub_cmd_t                 o_scrub_cmd,
    input  logic                       i_scrub_ready,
    output ecc_report_t                o_report       [MEMS],
    output logic        [  LANE_W-1:0] o_report_lane  [MEMS],
    input  logic                       i_repair_valid,
    input  logic        [MEM_ID_W-1:0] i_repair_mem_id,
    input  logic        [   ROW_W-1:0] i_repair_row
);

  localparam int ACTION_INDEX = int'(MEM_ID_ACTION);
  localparam int QUEUE_DEPTH = 4;
  localparam int ID_SPACE = 1 << MEM_ID_W;

  function automatic int mem_depth(int index);
    int local_index;
    if (index == ACTION_INDEX) return action_depth(RULES);
    local_index = index % TREE_MEMS;
    if (local_index == LOCAL_CUT0) return cut0_depth(RULES, TREES);
    if (local_index == LOCAL_CUT1) return cut1_depth(RULES, TREES);
    if (local_index < LOCAL_LEAF0) return split_depth(RULES, TREES);
    return leaf_depth(RULES, TREES, LEAF_SIZE);
  endfunction

  function automatic int deepest();
    int depth;
    depth = 2;
    for (int index = 0; index < MEMS; index++) begin
      if (mnt_mem_exists(index, TREES, LEAF_SIZE) && mem_depth(index) > depth) begin
        depth = mem_depth(index);
      end
    end
    return depth;
  endfunction

  localparam int DEEPEST = deepest();
  localparam int SCRUB_ROW_W = $clog2(DEEPEST);
  localparam logic [SCRUB_ROW_W-1:0] LAST_ROW = SCRUB_ROW_W'(DEEPEST - 1);
  localparam logic [MEMS-1:0] EXISTING = mnt_present(TREES, LEAF_SIZE);

  function automatic logic [MEMS-1:0][SCRUB_ROW_W-1:0] row_masks();
    logic [MEMS-1:0][SCRUB_ROW_W-1:0] masks;
    for (int index = 0; index < MEMS; index++) begin
      masks[index] = EXISTING[index] ? SCRUB_ROW_W'(mem_depth(index) - 1) : '0;
    end
    return masks;
  endfunction

  localparam logic [MEMS-1:0][SCRUB_ROW_W-1:0] ROW_MASKS = row_masks();

  // command register towards the head
  logic cmd_valid_r;
  logic cmd_repair_r;
  logic [MEM_ID_W-1:0] cmd_mem_id_r;
  logic [ROW_W-1:0] cmd_row_r;
  logic [MEMS-1:0] cmd_select_r;
  logic handshake;
  logic load;

  assign handshake = cmd_valid_r && i_scrub_ready;
  assign load = !cmd_valid_r || i_scrub_ready;

  // scrub credits, one per memory
  logic [MEMS-1:0] credit_r;
  logic [MEMS-1:0] freed;
  logic [MEMS-1:0] taken;
  logic [MEMS-1:0] offered;
  logic [MEMS-1:0] available;
  logic [ID_SPACE-1:0] available_by_id;

  assign taken = handshake ? cmd_select_r : '0;
  assign offered = cmd_valid_r ? cmd_select_r : '0;
  assign available = credit_r & ~offered;
  assign available_by_id = ID_SPACE'(available);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) credit_r <= EXISTING;
    else credit_r <= (credit_r & ~taken) | freed;
  end

  // rounds: one row of every memory per interval
  logic [15:0] interval;
  logic [15:0] timer_r;
  logic round_active_r;
  logic round_done;
  logic round_start;
  logic [MEMS-1:0] pending_r;
  logic [MEMS-1:0] pending_nxt;
  logic [SCRUB_ROW_W-1:0] row_r;
  logic [SCRUB_ROW_W-1:0] row_nxt;
  logic [31:0] passes_r;
  logic pass_end_r;
  logic round_in_register;
  logic [MEMS-1:0] round_pick;
  logic round_load;

  assign interval = (i_interval == '0) ? 16'd1 : i_interval;
  assign round_in_register = cmd_valid_r && !cmd_repair_r;
  // a round ends in the cycle its last command is handed over
  assign round_done = round_active_r && (pending_r == '0) && (!round_in_register || i_scrub_ready);
  assign round_start = i_enable && (timer_r == '0) && (!round_active_r || round_done);

  assign row_nxt = !round_done ? row_r : (row_r == LAST_ROW) ? '0 : row_r + 1'b1;
  assign pending_nxt = round_start ? EXISTING : round_load ? pending_r & ~round_pick : pending_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      timer_r <= '0;
      round_active_r <= 1'b0;
      pending_r <= '0;
      row_r <= '0;
      passes_r <= '0;
      pass_end_r <= 1'b0;
    end else begin
      if (round_start) timer_r <= interval - 1'b1;
      else if (timer_r != '0) timer_r <= timer_r - 1'b1;

      if (round_start) round_active_r <= 1'b1;
      else if (round_done) round_active_r <= 1'b0;

      pending_r <= pending_nxt;
      row_r <= row_nxt;
      // the count follows the wrap by a cycle, to keep the round logic off the adder
      pass_end_r <= round_done && row_r == LAST_ROW;
      if (pass_end_r) passes_r <= passes_r + 1'b1;
    end
  end

  assign o_passes = passes_r;

  // repair queue, fed by corrected key reads that the log took
  logic [QUEUE_DEPTH-1:0] queue_valid_r;
  logic [MEM_ID_W-1:0] queue_mem_id_r[QUEUE_DEPTH];
  logic [ROW_W-1:0] queue_row_r[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] queue_valid_nxt;
  logic [MEM_ID_W-1:0] queue_mem_id_nxt[QUEUE_DEPTH];
  logic [ROW_W-1:0] queue_row_nxt[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] repair_ready;
  logic [QUEUE_DEPTH-1:0] repair_pick;
  logic [QUEUE_DEPTH-1:0] shift;
  logic repair_load;
  logic queue_push;
  logic duplicate;

  // the oldest repair whose memory holds its credit goes first
  always_comb begin
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      repair_ready[slot] = queue_valid_r[slot] && available_by_id[queue_mem_id_r[slot]];
    end
  end

  assign repair_pick = repair_ready & (~repair_ready + 1'b1);
  assign repair_load = load && (|repair_ready);

  always_comb begin
    logic removed;
    removed = 1'b0;
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      removed |= repair_pick[slot];
      shift[slot] = repair_load && removed;
    end
  end

  always_comb begin
    duplicate = cmd_valid_r && cmd_repair_r && (cmd_mem_id_r == i_repair_mem_id) &&
        (cmd_row_r == i_repair_row);
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      duplicate |= queue_valid_r[slot] && (queue_mem_id_r[slot] == i_repair_mem_id) &&
          (queue_row_r[slot] == i_repair_row);
    end
  end

  // a full queue drops the request and leaves the row to the rounds
  assign queue_push = i_repair_valid && !duplicate &&
      (!queue_valid_r[QUEUE_DEPTH-1] || repair_load);

  always_comb begin
    logic placed;
    for (int slot = 0; slot < QUEUE_DEPTH - 1; slot++) begin
      queue_valid_nxt[slot] = shift[slot] ? queue_valid_r[slot+1] : queue_valid_r[slot];
      queue_mem_id_nxt[slot] = shift[slot] ? queue_mem_id_r[slot+1] : queue_mem_id_r[slot];
      queue_row_nxt[slot] = shift[slot] ? queue_row_r[slot+1] : queue_row_r[slot];
    end
    queue_valid_nxt[QUEUE_DEPTH-1] = queue_valid_r[QUEUE_DEPTH-1] && !shift[QUEUE_DEPTH-1];
    queue_mem_id_nxt[QUEUE_DEPTH-1] = queue_mem_id_r[QUEUE_DEPTH-1];
    queue_row_nxt[QUEUE_DEPTH-1] = queue_row_r[QUEUE_DEPTH-1];

    placed = 1'b0;
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      if (queue_push && !placed && !queue_valid_nxt[slot]) begin
        queue_valid_nxt[slot] = 1'b1;
        queue_mem_id_nxt[slot] = i_repair_mem_id;
        queue_row_nxt[slot] = i_repair_row;
        placed = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) queue_valid_r <= '0;
    else queue_valid_r <= queue_valid_nxt;
  end

  always_ff @(posedge i_clk) begin
    queue_mem_id_r <= queue_mem_id_nxt;
    queue_row_r <= queue_row_nxt;
  end

  // next command: a repair, else the lowest memory still owed a round read
  logic [MEMS-1:0] round_ready;
  logic [SCRUB_ROW_W-1:0] round_mask;
  logic [MEM_ID_W-1:0] round_mem_id;
  logic [MEM_ID_W-1:0] repair_pick_mem_id;
  logic [ROW_W-1:0] repair_pick_row;
  logic [MEMS-1:0] repair_select;

  assign round_ready = pending_r & available;
  assign round_pick  = MEMS'(lowest_one(PICK_W'(round_ready)));
  assign round_load  = load && !(|repair_ready) && (|round_ready);

  always_comb begin
    round_mask   = '0;
    round_mem_id = '0;
    for (int index = 0; index < MEMS; index++) begin
      round_mask |= ROW_MASKS[index] & {SCRUB_ROW_W{round_pick[index]}};
      round_mem_id |= MEM_ID_W'(index) & {MEM_ID_W{round_pick[index]}};
    end
  end

  always_comb begin
    repair_pick_mem_id = '0;
    repair_pick_row = '0;
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      repair_pick_mem_id |= queue_mem_id_r[slot] & {MEM_ID_W{repair_pick[slot]}};
      repair_pick_row |= queue_row_r[slot] & {ROW_W{repair_pick[slot]}};
    end
    for (int index = 0; index < MEMS; index++) begin
      repair_select[index] = EXISTING[index] && (repair_pick_mem_id == MEM_ID_W'(index));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_valid_r <= 1'b0;
      cmd_repair_r <= 1'b0;
      cmd_mem_id_r <= '0;
      cmd_row_r <= '0;
      cmd_select_r <= '0;
    end else if (load) begin
      cmd_valid_r  <= repair_load || round_load;
      cmd_repair_r <= repair_load;
      if (repair_load) begin
        cmd_mem_id_r <= repair_pick_mem_id;
        cmd_row_r <= repair_pick_row;
        cmd_select_r <= repair_select;
      end else begin
        cmd_mem_id_r <= round_mem_id;
        cmd_row_r <= ROW_W'(row_r & round_mask);
        cmd_select_r <= round_pick;
      end
    end
  end

  always_comb begin
    o_scrub_cmd = '0;
    o_scrub_cmd.valid = cmd_valid_r;
    o_scrub_cmd.mem_id = cmd_mem_id_r;
    o_scrub_cmd.row = cmd_row_r;
  end

  // outcomes, reported with the row sent to each memory
  // The copies' outcomes of one read arrive together. They are reported one
  // copy a cycle in lane order, so that no copy's outcome is lost to another
  // copy's in the log's arbitration.
  for (genvar index = 0; index < MEMS; index++) begin : g_memory
    if (EXISTING[index]) begin : g_on
      logic [ROW_W-1:0] sent_row_r;
      logic [LANES-1:0] corrected;
      logic [LANES-1:0] uncorrectable;
      logic [LANES-1:0] report_pick;
      logic [LANES-1:0] held_corrected_r;
      logic [LANES-1:0] held_uncorrectable_r;

      assign freed[index] = i_mnt_status[index].scrub_freed;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) sent_row_r <= '0;
        else if (taken[index]) sent_row_r <= cmd_row_r;
      end

      assign corrected = LANES'(i_mnt_status[index].scrub_corrected) | held_corrected_r;
      assign uncorrectable = LANES'(i_mnt_status[index].scrub_uncorrectable) | held_uncorrectable_r;

      always_comb begin
        report_pick = '0;
        for (int lane = LANES - 1; lane >= 0; lane--) begin
          if (corrected[lane] || uncorrectable[lane]) report_pick = LANES'(1) << lane;
        end
      end

      if (LANES > 1) begin : g_hold
        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            held_corrected_r <= '0;
            held_uncorrectable_r <= '0;
          end else begin
            held_corrected_r <= corrected & ~report_pick;
            held_uncorrectable_r <= uncorrectable & ~report_pick;
          end
        end
      end else begin : g_single
        assign held_corrected_r = '0;
        assign held_uncorrectable_r = '0;
      end

      always_comb begin
        o_report[index] = '0;
        o_report[index].valid = report_pick != '0;
        o_report[index].uncorrectable = (report_pick & uncorrectable) != '0;
        o_report[index].mem_id = MEM_ID_W'(index);
        o_report[index].row = sent_row_r;
        o_report_lane[index] = '0;
        for (int lane = 0; lane < LANES; lane++) begin
          if (report_pick[lane]) o_report_lane[index] = LANE_W'(lane);
        end
      end

`ifndef SYNTHESIS
      a_outcome_outstanding :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          i_mnt_status[index].scrub_corrected != '0 ||
          i_mnt_status[index].scrub_uncorrectable != '0 |-> !credit_r[index]);

      a_outcome_kind :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (i_mnt_status[index].scrub_corrected & i_mnt_status[index].scrub_uncorrectable) == '0);

      if (LANES < MAX_LANES) begin : g_lanes_absent
        a_outcome_lanes :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            i_mnt_status[index].scrub_corrected[MAX_LANES-1:LANES] == '0 &&
            i_mnt_status[index].scrub_uncorrectable[MAX_LANES-1:LANES] == '0);
      end

      a_held_before_next :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          (held_corrected_r | held_uncorrectable_r) != '0 |->
          i_mnt_status[index].scrub_corrected == '0 &&
          i_mnt_status[index].scrub_uncorrectable == '0 && !taken[index] &&
          (!$past(
          i_rst_n
      ) || !$past(
          taken[index]
      )));

      // with one copy the outcome and the free come together
      if (LANES == 1) begin : g_single_frees
        a_uncorrectable_frees :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            i_mnt_status[index].scrub_uncorrectable != '0 |->
            i_mnt_status[index].scrub_freed && i_mnt_status[index].scrub_corrected == '0);
      end

      a_sent_row_in_memory :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          cmd_valid_r && cmd_select_r[index] |-> 32'(cmd_row_r) < mem_depth(
          index
      ));
`endif
    end else begin : g_off
      assign freed[index] = 1'b0;
      assign o_report[index] = '0;
      assign o_report_lane[index] = '0;
    end
  end

  if (DEEPEST != (1 << SCRUB_ROW_W)) begin : g_depth_check
    $error("deepest memory of %0d rows is not a power of two", DEEPEST);
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  a_credit_taken_once :
  assert property (disable iff (!i_rst_n) cmd_valid_r |-> (cmd_select_r & ~credit_r) == '0);

  a_freed_outstanding :
  assert property (disable iff (!i_rst_n) (freed & credit_r) == '0);

  a_command_existing :
  assert property (disable iff (!i_rst_n) cmd_valid_r |-> $onehot(
      cmd_select_r
  ) && (cmd_select_r & ~EXISTING) == '0 && mnt_mem_exists(
      int'(cmd_mem_id_r), TREES, LEAF_SIZE
  ));

  a_command_id :
  assert property (disable iff (!i_rst_n) cmd_valid_r |-> cmd_select_r[cmd_mem_id_r]);

  a_command_held :
  assert property (disable iff (!i_rst_n)
      i_rst_n && cmd_valid_r && !i_scrub_ready |=> cmd_valid_r && $stable(
      cmd_mem_id_r
  ) && $stable(
      cmd_row_r
  ) && $stable(
      cmd_repair_r
  ));

  a_absent_quiet :
  assert property (disable iff (!i_rst_n) (credit_r & ~EXISTING) == '0);

  a_queue_packed :
  assert property (disable iff (!i_rst_n) ((queue_valid_r + 1'b1) & queue_valid_r) == '0);

  a_repair_existing :
  assert property (disable iff (!i_rst_n) i_repair_valid |-> mnt_mem_exists(
      int'(i_repair_mem_id), TREES, LEAF_SIZE
  ));

  a_round_rows_held :
  assert property (disable iff (!i_rst_n) i_rst_n && round_active_r && !round_done |=> $stable(
      row_r
  ));

  a_round_one_each :
  assert property (disable iff (!i_rst_n) round_start |-> pending_r == '0);

  a_passes_on_wrap :
  assert property (disable iff (!i_rst_n) $past(
      i_rst_n
  ) && passes_r != $past(
      passes_r
  ) |-> $past(
      row_r == '0
  ));
`endif

endmodule
