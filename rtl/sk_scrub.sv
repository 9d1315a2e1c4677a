module sk_scrub
  import sk_pkg::*;
#(
    parameter  int TREES     = 4,
    parameter  int LEAF_SIZE = 8,
    parameter  int RULES     = 32768,
    localparam int MEMS      = MAX_TREES * TREE_MEMS + 1
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_enable,
    input  logic        [        15:0] i_interval,
    output logic        [        31:0] o_passes,
    // only the granted writes of the memory side are watched
    // verilator lint_off UNUSEDSIGNAL
    input  mnt_req_t                   i_mem_req      [MEMS],
    input  mnt_rsp_t                   i_mem_rsp      [MEMS],
    // verilator lint_on UNUSEDSIGNAL
    output mnt_req_t                   o_scrub_req    [MEMS],
    input  mnt_rsp_t                   i_scrub_rsp    [MEMS],
    output ecc_report_t                o_report       [MEMS],
    input  logic                       i_repair_valid,
    input  logic        [MEM_ID_W-1:0] i_repair_mem_id,
    input  logic        [   ROW_W-1:0] i_repair_row
);

  localparam int ACTION_INDEX = int'(MEM_ID_ACTION);
  localparam int QUEUE_DEPTH = 4;

  function automatic logic mem_exists(int index);
    int pipeline;
    int local_index;
    if (index == ACTION_INDEX) return 1'b1;
    pipeline = index / TREE_MEMS;
    local_index = index % TREE_MEMS;
    return pipeline < TREES && (local_index < LOCAL_LEAF0 || local_index - LOCAL_LEAF0 < LEAF_SIZE);
  endfunction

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
      if (mem_exists(index) && mem_depth(index) > depth) depth = mem_depth(index);
    end
    return depth;
  endfunction

  function automatic logic [MEMS-1:0] existing();
    logic [MEMS-1:0] mask;
    for (int index = 0; index < MEMS; index++) mask[index] = mem_exists(index);
    return mask;
  endfunction

  localparam int DEEPEST = deepest();
  localparam int SCRUB_ROW_W = $clog2(DEEPEST);
  localparam logic [SCRUB_ROW_W-1:0] LAST_ROW = SCRUB_ROW_W'(DEEPEST - 1);
  localparam logic [MEMS-1:0] EXISTING = existing();

  // rounds: one row of every memory per interval
  logic [15:0] interval;
  logic [15:0] timer_r;
  logic round_active_r;
  logic round_done;
  logic round_start;
  logic [MEMS-1:0] pending_r;
  logic [MEMS-1:0] scrub_grant;
  logic [SCRUB_ROW_W-1:0] row_r;
  logic [SCRUB_ROW_W-1:0] row1_r;
  logic [SCRUB_ROW_W-1:0] row2_r;
  logic [31:0] passes_r;
  logic pass_end_r;

  assign interval = (i_interval == '0) ? 16'd1 : i_interval;
  // a round ends in the cycle of its last grant, so an interval of 1 reads every cycle
  assign round_done = round_active_r && ((pending_r & ~scrub_grant) == '0);
  assign round_start = i_enable && (timer_r == '0) && (!round_active_r || round_done);

  logic [SCRUB_ROW_W-1:0] row_nxt;
  logic [MEMS-1:0] pending_nxt;

  assign row_nxt = !round_done ? row_r : (row_r == LAST_ROW) ? '0 : row_r + 1'b1;
  assign pending_nxt = round_start ? EXISTING : (pending_r & ~scrub_grant);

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

  // row of the reads that return now
  always_ff @(posedge i_clk) begin
    row1_r <= row_r;
    row2_r <= row1_r;
  end

  assign o_passes = passes_r;

  // repair queue, fed by corrected errors and drained by the engine
  typedef enum logic [2:0] {
    ENGINE_IDLE   = 3'd0,
    ENGINE_READ   = 3'd1,
    ENGINE_WAIT   = 3'd2,
    ENGINE_RETURN = 3'd3,
    ENGINE_WRITE  = 3'd4
  } engine_state_e;

  engine_state_e engine_state_r;
  logic [MEMS-1:0] engine_select_r;
  logic [MEM_ID_W-1:0] engine_mem_id_r;
  logic [ROW_W-1:0] engine_row_r;
  logic [MAX_ROW_DATA_W-1:0] engine_data_r;
  logic engine_dirty_r;

  logic [QUEUE_DEPTH-1:0] queue_valid_r;
  logic [MEM_ID_W-1:0] queue_mem_id_r[QUEUE_DEPTH];
  logic [ROW_W-1:0] queue_row_r[QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] queue_valid_nxt;
  logic [MEM_ID_W-1:0] queue_mem_id_nxt[QUEUE_DEPTH];
  logic [ROW_W-1:0] queue_row_nxt[QUEUE_DEPTH];
  logic queue_pop;
  logic queue_push;
  logic duplicate;

  assign queue_pop = (engine_state_r == ENGINE_IDLE) && queue_valid_r[0];

  always_comb begin
    duplicate = (engine_state_r != ENGINE_IDLE) && (engine_mem_id_r == i_repair_mem_id) &&
        (engine_row_r == i_repair_row);
    for (int slot = 0; slot < QUEUE_DEPTH; slot++) begin
      duplicate |= queue_valid_r[slot] && (queue_mem_id_r[slot] == i_repair_mem_id) &&
          (queue_row_r[slot] == i_repair_row);
    end
  end

  // a full queue drops the request and leaves the row to the scrubber
  assign queue_push = i_repair_valid && !duplicate && (!queue_valid_r[QUEUE_DEPTH-1] || queue_pop);

  always_comb begin
    logic placed;
    queue_valid_nxt = queue_valid_r;
    queue_mem_id_nxt = queue_mem_id_r;
    queue_row_nxt = queue_row_r;

    if (queue_pop) begin
      for (int slot = 0; slot < QUEUE_DEPTH - 1; slot++) begin
        queue_valid_nxt[slot] = queue_valid_r[slot+1];
        queue_mem_id_nxt[slot] = queue_mem_id_r[slot+1];
        queue_row_nxt[slot] = queue_row_r[slot+1];
      end
      queue_valid_nxt[QUEUE_DEPTH-1] = 1'b0;
    end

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

  // one engine serves every memory, because corrected errors are rare; it reads a
  // row and writes it back corrected unless the row was written since the read
  logic engine_request;
  logic engine_write;
  logic [MEMS-1:0] engine_grants;
  logic engine_grant;
  logic return_valid;
  logic return_corrected;
  logic return_uncorrectable;
  logic [MAX_ROW_DATA_W-1:0] return_data;
  logic watched_write;
  logic [ROW_W-1:0] watched_row;
  logic foreign_write;

  assign engine_request = (engine_state_r == ENGINE_READ) ||
      (engine_state_r == ENGINE_WRITE && !engine_dirty_r);
  assign engine_write = (engine_state_r == ENGINE_WRITE);
  assign engine_grant = |engine_grants;

  always_comb begin
    return_valid = 1'b0;
    return_corrected = 1'b0;
    return_uncorrectable = 1'b0;
    return_data = '0;
    watched_write = 1'b0;
    watched_row = '0;
    for (int index = 0; index < MEMS; index++) begin
      if (EXISTING[index]) begin
        return_valid |= engine_select_r[index] && i_scrub_rsp[index].rvalid;
        return_corrected |= engine_select_r[index] && (|i_scrub_rsp[index].rcorrected);
        return_uncorrectable |= engine_select_r[index] && (|i_scrub_rsp[index].runcorrectable);
        return_data |= i_scrub_rsp[index].rdata & {MAX_ROW_DATA_W{engine_select_r[index]}};
        watched_write |= engine_select_r[index] && i_mem_req[index].valid &&
            i_mem_req[index].write && i_mem_rsp[index].ready;
        watched_row |= i_mem_req[index].row & {ROW_W{engine_select_r[index]}};
      end
    end
  end

  assign foreign_write = watched_write && (watched_row == engine_row_r) &&
      !(engine_write && engine_grant);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      engine_state_r <= ENGINE_IDLE;
      engine_select_r <= '0;
      engine_mem_id_r <= '0;
      engine_row_r <= '0;
      engine_dirty_r <= 1'b0;
    end else begin
      case (engine_state_r)
        ENGINE_IDLE: begin
          if (queue_pop) begin
            engine_state_r <= ENGINE_READ;
            engine_mem_id_r <= queue_mem_id_r[0];
            engine_row_r <= queue_row_r[0];
            for (int index = 0; index < MEMS; index++) begin
              engine_select_r[index] <= EXISTING[index] && (queue_mem_id_r[0] == MEM_ID_W'(index));
            end
          end
        end
        ENGINE_READ: begin
          if (engine_grant) engine_state_r <= ENGINE_WAIT;
        end
        ENGINE_WAIT: begin
          engine_state_r <= ENGINE_RETURN;
        end
        ENGINE_RETURN: begin
          engine_state_r <= (return_corrected && !return_uncorrectable) ? ENGINE_WRITE : ENGINE_IDLE;
        end
        ENGINE_WRITE: begin
          if (engine_dirty_r || engine_grant) engine_state_r <= ENGINE_IDLE;
        end
        default: begin
          engine_state_r <= ENGINE_IDLE;
        end
      endcase

      if (engine_state_r == ENGINE_READ) engine_dirty_r <= 1'b0;
      else if (foreign_write) engine_dirty_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (engine_state_r == ENGINE_RETURN) engine_data_r <= return_data;
  end

  logic [ROW_W-1:0] engine_row_nxt;

  assign engine_row_nxt = queue_pop ? queue_row_r[0] : engine_row_r;

  // maintenance port of each memory; a waiting request keeps its owner
  for (genvar index = 0; index < MEMS; index++) begin : g_port
    if (EXISTING[index]) begin : g_on
      localparam logic [SCRUB_ROW_W-1:0] ROW_MASK = SCRUB_ROW_W'(mem_depth(index) - 1);

      logic request_r;
      logic engine_owner_r;
      logic request_write_r;
      logic [ROW_W-1:0] request_row_r;
      logic grant;
      logic waiting;
      logic engine_grant_here;
      logic foreign_write_here;
      logic dirty_nxt;
      logic engine_write_nxt;
      logic engine_here_nxt;
      logic engine_owner_nxt;
      logic request_nxt;

      assign grant = request_r && i_scrub_rsp[index].ready;
      assign waiting = request_r && !grant;
      assign scrub_grant[index] = grant && !engine_owner_r;
      assign engine_grants[index] = grant && engine_owner_r;
      assign engine_grant_here = engine_grants[index];

      // The request is registered next to the memory, because the engine state
      // reaches every port and is too slow to drive the memories directly. The
      // engine's next step is worked out here from this port's own grant and
      // write traffic, which stand for the engine's whenever it has this memory.
      assign foreign_write_here = i_mem_req[index].valid && i_mem_req[index].write &&
          i_mem_rsp[index].ready && (i_mem_req[index].row == engine_row_r) &&
          !(engine_write && engine_grant_here);
      assign dirty_nxt = (engine_state_r != ENGINE_READ) && (engine_dirty_r || foreign_write_here);

      always_comb begin
        engine_write_nxt = 1'b0;
        engine_here_nxt  = 1'b0;
        unique case (engine_state_r)
          ENGINE_IDLE: begin
            engine_here_nxt = queue_pop && (queue_mem_id_r[0] == MEM_ID_W'(index));
          end
          ENGINE_READ: begin
            engine_here_nxt = engine_select_r[index] && !engine_grant_here;
          end
          ENGINE_RETURN: begin
            engine_write_nxt = engine_select_r[index] && (|i_scrub_rsp[index].rcorrected) &&
                !(|i_scrub_rsp[index].runcorrectable);
            engine_here_nxt = engine_write_nxt && !dirty_nxt;
          end
          ENGINE_WRITE: begin
            engine_write_nxt = engine_select_r[index] && !engine_dirty_r && !engine_grant_here;
            engine_here_nxt  = engine_write_nxt && !dirty_nxt;
          end
          default: begin
          end
        endcase
      end

      // the engine goes first, because a repair holds a port for one grant only
      assign engine_owner_nxt = waiting ? engine_owner_r : engine_here_nxt;
      assign request_nxt = engine_owner_nxt ? engine_here_nxt : pending_nxt[index];

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          request_r <= 1'b0;
          engine_owner_r <= 1'b0;
          request_write_r <= 1'b0;
          request_row_r <= '0;
        end else begin
          request_r <= request_nxt;
          engine_owner_r <= engine_owner_nxt;
          request_write_r <= engine_owner_nxt && engine_write_nxt;
          request_row_r <= engine_owner_nxt ? engine_row_nxt : ROW_W'(row_nxt & ROW_MASK);
        end
      end

      always_comb begin
        o_scrub_req[index] = '0;
        o_scrub_req[index].valid = request_r;
        o_scrub_req[index].write = request_write_r;
        o_scrub_req[index].row = request_row_r;
        o_scrub_req[index].data = engine_data_r;
      end

      logic engine_return;
      logic return_corrected_here;
      logic return_uncorrectable_here;

      // every read return of the memory is a scrub or repair read
      assign engine_return = (engine_state_r == ENGINE_RETURN) && engine_select_r[index];
      assign return_corrected_here = |i_scrub_rsp[index].rcorrected;
      assign return_uncorrectable_here = |i_scrub_rsp[index].runcorrectable;

      always_comb begin
        o_report[index] = '0;
        o_report[index].valid = i_scrub_rsp[index].rvalid &&
            (return_corrected_here || return_uncorrectable_here);
        o_report[index].uncorrectable = return_uncorrectable_here;
        o_report[index].mem_id = MEM_ID_W'(index);
        o_report[index].row = engine_return ? engine_row_r : ROW_W'(row2_r & ROW_MASK);
      end

`ifndef SYNTHESIS
      logic waiting_r;
      logic [ROW_W-1:0] request_row_past_r;
      logic request_write_past_r;
      logic engine_owner_past_r;

      always_ff @(posedge i_clk) begin
        waiting_r <= waiting;
        request_row_past_r <= request_row_r;
        request_write_past_r <= request_write_r;
        engine_owner_past_r <= engine_owner_r;
      end

      a_request_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          waiting_r && !engine_owner_past_r |-> request_r && !request_write_r &&
          request_row_r == request_row_past_r);

      a_engine_read_held :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          waiting_r && engine_owner_past_r && !request_write_past_r |-> request_r &&
          request_row_r == request_row_past_r);

      a_engine_request_selected :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          request_r && engine_owner_r |-> engine_select_r[index] && engine_request);

      a_row_in_memory :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          request_r |-> 32'(request_row_r) < mem_depth(
          index
      ));
`endif
    end else begin : g_off
      assign o_scrub_req[index] = '0;
      assign o_report[index] = '0;
      assign scrub_grant[index] = 1'b0;
      assign engine_grants[index] = 1'b0;
    end
  end

  if (DEEPEST != (1 << SCRUB_ROW_W)) begin : g_depth_check
    $error("deepest memory of %0d rows is not a power of two", DEEPEST);
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  a_engine_one_port :
  assert property (disable iff (!i_rst_n) $onehot0(engine_grants));

  a_engine_one_memory :
  assert property (disable iff (!i_rst_n) engine_state_r != ENGINE_IDLE |-> $onehot(
      engine_select_r
  ));

  a_return_in_time :
  assert property (disable iff (!i_rst_n) engine_state_r == ENGINE_RETURN |-> return_valid);

  a_no_write_after_uncorrectable :
  assert property (disable iff (!i_rst_n)
      engine_state_r == ENGINE_RETURN && return_uncorrectable |=> engine_state_r == ENGINE_IDLE);

  a_queue_packed :
  assert property (disable iff (!i_rst_n) ((queue_valid_r + 1'b1) & queue_valid_r) == '0);

  a_round_rows_held :
  assert property (disable iff (!i_rst_n) round_active_r && !round_done |=> $stable(row_r));

  a_passes_on_wrap :
  assert property (disable iff (!i_rst_n) passes_r != $past(passes_r) |-> $past(row_r == '0));

  a_grant_pending :
  assert property (disable iff (!i_rst_n) (scrub_grant & ~pending_r) == '0);
`endif

endmodule
