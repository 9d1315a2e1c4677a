module sk_meter
  import sk_pkg::*;
#(
    parameter int RULES = 32768,
    parameter int LANES = 1
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_init_done,

    // lanes
    input  meter_req_t   i_req  [LANES],
    input  meter_class_t i_class[LANES],
    output meter_rsp_t   o_rsp  [LANES],

    // profiles and clocks
    input  meter_profile_t               i_profiles    [METER_PROFILES],
    input  logic                         i_apply,
    output logic                         o_apply_ready,
    output logic           [METER_W-1:0] o_peak_clock  [METER_PROFILES],
    output logic           [METER_W-1:0] o_commit_clock[METER_PROFILES],

    // host commands and sweep
    input  meter_cmd_t            i_cmd,
    output logic                  o_cmd_ready,
    output meter_cmd_rsp_t        o_cmd_rsp,
    input  logic                  i_sweep_enable,
    output logic           [31:0] o_sweep_passes,

    // errors, where an injection into a meter bank ignores its lane
    // verilator lint_off UNUSEDSIGNAL
    input  inj_arm_t      i_inj_arm,
    // verilator lint_on UNUSEDSIGNAL
    output logic          o_inj_taken,
    output meter_report_t o_report   [LANES*LANES]
);

  localparam int RULE_BITS = $clog2(RULES);
  localparam int BANKS = LANES * LANES;
  localparam int DATA_W = METER_ROW_W + LANES - 1;
  localparam int CW = secded_cw_width(DATA_W);
  localparam logic [RULE_BITS-1:0] LAST_RULE = RULE_BITS'(RULES - 1);
  localparam meter_row_t FULL_ROW = '0;

  // what a slot without a key carries
  typedef enum logic [1:0] {
    OP_NONE    = 2'd0,
    OP_SWEEP   = 2'd1,
    OP_COMMAND = 2'd2,
    OP_REPAIR  = 2'd3
  } op_e;

  // a row with the tags of the writer-1 and writer-0 banks
  typedef struct packed {
    logic [1:0] tags;
    meter_row_t row;
  } state_t;

  // one writer's update, forwarded until it has landed
  typedef struct packed {
    logic                 valid;
    logic [RULE_BITS-1:0] rule;
    state_t               state;
  } record_t;

  function automatic logic hits(logic valid, logic [RULE_BITS-1:0] written,
                                logic [RULE_BITS-1:0] rule);
    return valid && (written == rule);
  endfunction

  // banks b of reader r
  function automatic logic [BANKS-1:0] reader_banks(int reader);
    logic [BANKS-1:0] banks;
    banks = '0;
    for (int bank = 0; bank < BANKS; bank++) banks[bank] = (bank % LANES == reader);
    return banks;
  endfunction

  logic init_done;

  // request stage
  logic [LANES-1:0] key_read;
  logic repair_go;
  logic command_go;
  logic sweep_go;
  logic [RULE_BITS-1:0] issue_row;
  op_e issue_op;
  meter_op_e command_op_r;
  meter_row_t command_row_r;
  logic command_done;
  logic repair_held[METER_REPAIRS];
  logic [RULE_BITS-1:0] repair_rule[METER_REPAIRS];
  logic repair_refused[LANES];
  logic fail[LANES];
  logic [RULE_BITS-1:0] loop_rule_r[LANES];
  logic read[LANES];
  logic [RULE_BITS-1:0] read_rule[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) key_read[lane] = i_req[lane].valid;
  end

  sk_meter_issue #(
      .RULES(RULES),
      .LANES(LANES)
  ) u_issue (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_init_done     (init_done),
      .i_key_read      (key_read),
      .i_cmd           (i_cmd),
      .o_cmd_ready     (o_cmd_ready),
      .i_command_done  (command_done),
      .o_command_op    (command_op_r),
      .o_command_row   (command_row_r),
      .i_sweep_enable  (i_sweep_enable),
      .i_fail          (fail),
      .i_fail_rule     (loop_rule_r),
      .o_repair_held   (repair_held),
      .o_repair_rule   (repair_rule),
      .o_repair_refused(repair_refused),
      .o_repair_go     (repair_go),
      .o_command_go    (command_go),
      .o_sweep_go      (sweep_go),
      .o_row           (issue_row)
  );

  always_comb begin
    if (repair_go) issue_op = OP_REPAIR;
    else if (command_go) issue_op = OP_COMMAND;
    else if (sweep_go) issue_op = OP_SWEEP;
    else issue_op = OP_NONE;
  end

  // a slot without a key reads every bank
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      read[lane] = key_read[lane] || (issue_op != OP_NONE);
      read_rule[lane] = key_read[lane] ? i_req[lane].rule_id[RULE_BITS-1:0] : issue_row;
    end
  end

  // read stage
  logic [LANES-1:0] read_key_r;
  op_e read_op_r;
  logic [RULE_BITS-1:0] read_rule_r[LANES];
  logic [FRAME_W-1:0] read_length_r[LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_key_r <= '0;
      read_op_r  <= OP_NONE;
    end else begin
      read_key_r <= key_read;
      read_op_r  <= issue_op;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      read_rule_r[lane]   <= read_rule[lane];
      read_length_r[lane] <= i_req[lane].frame_length;
    end
  end

  // correct stage
  logic [LANES-1:0] correct_key_r;
  op_e correct_op_r;
  logic [RULE_BITS-1:0] correct_rule_r[LANES];
  logic [FRAME_W-1:0] correct_length_r[LANES];
  logic correct_same_rule_r;
  logic [FRAME_W:0] correct_pair_length_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      correct_key_r <= '0;
      correct_op_r  <= OP_NONE;
    end else begin
      correct_key_r <= read_key_r;
      correct_op_r  <= read_op_r;
    end
  end

  always_ff @(posedge i_clk) begin
    correct_rule_r <= read_rule_r;
    correct_length_r <= read_length_r;
    correct_same_rule_r <= (read_rule_r[0] == read_rule_r[LANES-1]);
    correct_pair_length_r <= (FRAME_W + 1)'(read_length_r[0]) + (FRAME_W + 1)'(read_length_r[LANES-1]);
  end

  meter_row_t memory_row[LANES];
  logic [1:0] memory_tags[LANES];
  logic [BANKS-1:0] memory_corrected;
  logic [BANKS-1:0] memory_uncorrectable;

  // records of the three slots ahead that the loop has passed
  record_t result_record_r[LANES];
  record_t write_record_r[LANES];
  record_t written_record_r[LANES];

  // Each repair entry keeps the row of its rule as the updates of slots up to
  // a - 4 left it, so it stands in for the memory's row until the repair has
  // written every bank.
  state_t repair_state_r[METER_REPAIRS];

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < METER_REPAIRS; entry++) begin
      for (int writer = 0; writer < LANES; writer++) begin
        if (hits(
                result_record_r[writer].valid, result_record_r[writer].rule, repair_rule[entry]
            )) begin
          repair_state_r[entry] <= result_record_r[writer].state;
        end
      end
    end
  end

  // forwarding from the repair entries, then slots a - 5 to a - 3, newest last
  logic   old_hit  [LANES];
  state_t old_state[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      old_hit[lane]   = 1'b0;
      old_state[lane] = '0;
      for (int entry = 0; entry < METER_REPAIRS; entry++) begin
        if (hits(repair_held[entry], repair_rule[entry], correct_rule_r[lane])) begin
          old_hit[lane]   = 1'b1;
          old_state[lane] = repair_state_r[entry];
        end
      end
      for (int writer = 0; writer < LANES; writer++) begin
        if (hits(
                written_record_r[writer].valid, written_record_r[writer].rule, correct_rule_r[lane]
            )) begin
          old_hit[lane]   = 1'b1;
          old_state[lane] = written_record_r[writer].state;
        end
      end
      for (int writer = 0; writer < LANES; writer++) begin
        if (hits(
                write_record_r[writer].valid, write_record_r[writer].rule, correct_rule_r[lane]
            )) begin
          old_hit[lane]   = 1'b1;
          old_state[lane] = write_record_r[writer].state;
        end
      end
      for (int writer = 0; writer < LANES; writer++) begin
        if (hits(
                result_record_r[writer].valid, result_record_r[writer].rule, correct_rule_r[lane]
            )) begin
          old_hit[lane]   = 1'b1;
          old_state[lane] = result_record_r[writer].state;
        end
      end
    end
  end

  // bounds stage
  logic [LANES-1:0] bounds_metered_r;
  op_e bounds_op_r;
  logic [RATE_CLASS_W-1:0] bounds_class_r[LANES];
  logic [RULE_BITS-1:0] bounds_rule_r[LANES];
  logic [FRAME_W-1:0] bounds_length_r[LANES];
  logic bounds_same_rule_r;
  logic [FRAME_W:0] bounds_pair_length_r;
  state_t bounds_memory_r[LANES];
  logic bounds_old_hit_r[LANES];
  state_t bounds_old_state_r[LANES];
  logic [BANKS-1:0] bounds_corrected_r;
  logic [BANKS-1:0] bounds_uncorrectable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bounds_metered_r <= '0;
      bounds_op_r <= OP_NONE;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        bounds_metered_r[lane] <= correct_key_r[lane] && i_class[lane].metered;
      end
      bounds_op_r <= correct_op_r;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      bounds_class_r[lane] <= i_class[lane].rate_class;
      bounds_memory_r[lane] <= '{tags: memory_tags[lane], row: memory_row[lane]};
      bounds_old_state_r[lane] <= old_state[lane];
    end
    bounds_rule_r <= correct_rule_r;
    bounds_length_r <= correct_length_r;
    bounds_same_rule_r <= correct_same_rule_r;
    bounds_pair_length_r <= correct_pair_length_r;
    bounds_old_hit_r <= old_hit;
    bounds_corrected_r <= memory_corrected;
    bounds_uncorrectable_r <= memory_uncorrectable;
  end

  // profile select, one-hot, at the correct stage
  logic [METER_PROFILES-1:0] profile_select[LANES];
  logic [METER_W-1:0] peak_clock[LANES];
  logic [METER_W-1:0] commit_clock[LANES];
  logic [METER_BURST_W-1:0] peak_burst[LANES];
  logic [METER_BURST_W-1:0] commit_burst[LANES];
  logic red_drop[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      profile_select[lane] = METER_PROFILES'(1) << i_class[lane].rate_class;
    end
  end

  sk_meter_profiles #(
      .LANES(LANES)
  ) u_profiles (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_profiles        (i_profiles),
      .i_apply           (i_apply),
      .o_apply_ready     (o_apply_ready),
      .o_peak_clock      (o_peak_clock),
      .o_commit_clock    (o_commit_clock),
      .i_select          (profile_select),
      .o_peak_clock_sel  (peak_clock),
      .o_commit_clock_sel(commit_clock),
      .o_peak_burst_sel  (peak_burst),
      .o_commit_burst_sel(commit_burst),
      .o_red_drop_sel    (red_drop)
  );

  function automatic logic [METER_W-1:0] subtract(logic [METER_W-1:0] x, logic [METER_W-1:0] y);
    logic [METER_W-1:0] inverse;
    inverse = ~y;
    return METER_W'(prefix_add(SUM_MAX_W'(x), SUM_MAX_W'(inverse), 1'b1));
  endfunction

  // clocks of the memory row's class, for the re-base test and the finish values it moves
  logic [METER_W-1:0] loop_lag_peak_clock_r;
  logic [METER_W-1:0] loop_lag_commit_clock_r;

  always_ff @(posedge i_clk) begin
    loop_lag_peak_clock_r   <= o_peak_clock[bounds_memory_r[0].row.rate_class];
    loop_lag_commit_clock_r <= o_commit_clock[bounds_memory_r[0].row.rate_class];
  end

  // forwarding from slot a - 2, and the select of slot a - 1 for the loop
  logic paired;
  record_t loop_record[LANES];
  state_t base_state[LANES];
  logic base_memory[LANES];
  logic [LANES-1:0] previous_select[LANES];

  assign paired = (LANES > 1) && bounds_metered_r[0] && bounds_metered_r[LANES-1] &&
      bounds_same_rule_r;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic   near_hit;
      state_t near_state;
      near_hit   = 1'b0;
      near_state = '0;
      for (int writer = 0; writer < LANES; writer++) begin
        if (hits(
                result_record_r[writer].valid, result_record_r[writer].rule, bounds_rule_r[lane]
            )) begin
          near_hit   = 1'b1;
          near_state = result_record_r[writer].state;
        end
      end
      if (near_hit) base_state[lane] = near_state;
      else if (bounds_old_hit_r[lane]) base_state[lane] = bounds_old_state_r[lane];
      else base_state[lane] = bounds_memory_r[lane];
      base_memory[lane] = !near_hit && !bounds_old_hit_r[lane];

      previous_select[lane] = '0;
      for (int writer = LANES - 1; writer >= 0; writer--) begin
        if (hits(
                loop_record[writer].valid, loop_record[writer].rule, bounds_rule_r[lane]
            ) && previous_select[lane] == '0) begin
          previous_select[lane][writer] = 1'b1;
        end
      end
    end

    // a paired lane 1 takes lane 0's row and never its own read
    if (paired) begin
      base_state[LANES-1] = base_state[0];
      base_memory[LANES-1] = 1'b0;
      previous_select[LANES-1] = previous_select[0];
    end
  end

  // Every command and repair writes every bank with equal tags. So does a
  // sweep step whose row is not in flight, a clean row back unchanged, which
  // keeps its error and re-base tests out of the forwarding select and changes
  // no row or color.
  logic op_write;

  always_comb begin
    case (bounds_op_r)
      OP_SWEEP: op_write = (previous_select[0] == '0) && base_memory[0];
      OP_COMMAND, OP_REPAIR: op_write = 1'b1;
      default: op_write = 1'b0;
    endcase
  end

  // loop stage
  logic [LANES-1:0] loop_metered_r;
  op_e loop_op_r;
  logic [RATE_CLASS_W-1:0] loop_class_r[LANES];
  logic loop_paired_r;
  state_t loop_base_r[LANES];
  logic loop_base_memory_r[LANES];
  state_t loop_feed_r[LANES][LANES];
  logic loop_use_base_r[LANES];
  logic [BANKS-1:0] loop_corrected_r;
  logic [BANKS-1:0] loop_uncorrectable_r;
  logic loop_op_write_r;
  logic loop_red_drop_r[LANES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loop_metered_r <= '0;
      loop_op_r <= OP_NONE;
      loop_op_write_r <= 1'b0;
      loop_paired_r <= 1'b0;
    end else begin
      loop_metered_r <= bounds_metered_r;
      loop_op_r <= bounds_op_r;
      loop_op_write_r <= op_write;
      loop_paired_r <= paired;
    end
  end

  // Each lane takes its own copy of the rows of slot a - 1, zero unless the
  // lane takes that row, and of the base, zero unless it takes the base. The
  // loop then ORs its row together without a select, and the copies are not
  // joined with the result stage's flops, which drive every other reader.
  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int writer = 0; writer < LANES; writer++) begin
        loop_feed_r[lane][writer] <= previous_select[lane][writer] ? loop_record[writer].state : '0;
      end
      loop_base_r[lane] <= (previous_select[lane] == '0) ? base_state[lane] : '0;
      loop_use_base_r[lane] <= (previous_select[lane] == '0);
    end
    loop_class_r <= bounds_class_r;
    loop_rule_r <= bounds_rule_r;
    loop_base_memory_r <= base_memory;
    loop_corrected_r <= bounds_corrected_r;
    loop_uncorrectable_r <= bounds_uncorrectable_r;
    loop_red_drop_r <= red_drop;
  end

  // the newest row: the update of slot a - 1, else the base
  state_t current[LANES];
  meter_row_t current_row[LANES];
  logic memory_used[LANES];
  meter_row_t loop_row[LANES];
  color_e loop_color[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      current[lane] = loop_base_r[lane];
      for (int writer = 0; writer < LANES; writer++) current[lane] |= loop_feed_r[lane][writer];
      current_row[lane] = current[lane].row;
      memory_used[lane] = loop_use_base_r[lane] && loop_base_memory_r[lane];
      fail[lane] = loop_metered_r[lane] && memory_used[lane] &&
          (|(loop_uncorrectable_r & reader_banks(lane)));
    end
  end

  sk_meter_loop #(
      .LANES(LANES)
  ) u_loop (
      .i_clk         (i_clk),
      .i_length      (bounds_length_r),
      .i_pair_length (bounds_pair_length_r),
      .i_peak_clock  (peak_clock),
      .i_commit_clock(commit_clock),
      .i_peak_burst  (peak_burst),
      .i_commit_burst(commit_burst),
      .i_paired      (loop_paired_r),
      .i_class       (loop_class_r),
      .i_fail        (fail),
      .i_row         (current_row),
      .o_color       (loop_color),
      .o_row         (loop_row)
  );

  // row of a slot without a key, where a sweep step that writes has the memory row as its base
  function automatic logic in_lag_band(logic [METER_W-1:0] lag);
    return lag[METER_W-1:METER_W-2] == 2'b01 && lag[METER_W-3:0] != '0;
  endfunction

  logic peak_lagging;
  logic commit_lagging;

  always_comb begin
    logic [METER_W-1:0] peak_lag;
    logic [METER_W-1:0] commit_lag;
    peak_lag = subtract(loop_lag_peak_clock_r, loop_base_r[0].row.peak_finish);
    commit_lag = subtract(loop_lag_commit_clock_r, loop_base_r[0].row.commit_finish);
    peak_lagging = (loop_base_r[0].row.rate_class != '0) && in_lag_band(peak_lag);
    commit_lagging = (loop_base_r[0].row.rate_class != '0) && in_lag_band(commit_lag);
  end

  logic any_uncorrectable;
  meter_row_t op_row;

  assign any_uncorrectable = |loop_uncorrectable_r;

  always_comb begin
    op_row = current[0].row;
    case (loop_op_r)
      OP_SWEEP: begin
        if (peak_lagging) op_row.peak_finish = loop_lag_peak_clock_r;
        if (commit_lagging) op_row.commit_finish = loop_lag_commit_clock_r;
        if (any_uncorrectable) op_row = FULL_ROW;
      end
      OP_COMMAND: begin
        if (command_op_r == METER_OP_WRITE) op_row = command_row_r;
        else if (command_op_r == METER_OP_RESET) op_row = FULL_ROW;
        else if (memory_used[0] && any_uncorrectable) op_row = FULL_ROW;
      end
      default: ;
    endcase
  end

  // Writer 0 writes the tag it read from writer 1's row, and writer 1 the
  // inverse of the tag it read from writer 0's row.
  always_comb begin
    for (int writer = 0; writer < LANES; writer++) begin
      if (loop_op_r != OP_NONE) begin
        loop_record[writer] = '{
            valid: loop_op_write_r,
            rule: loop_rule_r[0],
            state: '{tags: '0, row: op_row}
        };
      end else begin
        loop_record[writer].valid = loop_metered_r[writer] && !(writer == 0 && loop_paired_r);
        loop_record[writer].rule = loop_rule_r[writer];
        loop_record[writer].state.row = loop_row[writer];
        if (writer == 0) loop_record[writer].state.tags = {2{current[writer].tags[1]}};
        else loop_record[writer].state.tags = {!current[writer].tags[0], current[writer].tags[0]};
      end
      if (LANES == 1) loop_record[writer].state.tags = '0;
    end
  end

  // result stage
  meter_rsp_t rsp_r[LANES];
  meter_report_t report_r[BANKS];
  meter_cmd_rsp_t command_rsp_r;
  logic [31:0] sweep_passes_r;
  logic inject_r;
  logic [METER_BANK_W-1:0] inject_bank_r;
  logic inject_two_r;
  logic [INJ_POS_W-1:0] inject_pos0_r;
  logic [INJ_POS_W-1:0] inject_pos1_r;
  logic inject;
  logic [MEM_ID_W-1:0] inject_offset;

  assign inject_offset = i_inj_arm.mem_id - MEM_ID_METER;
  assign inject = (loop_op_r == OP_COMMAND) && (command_op_r != METER_OP_READ) &&
      i_inj_arm.armed && (i_inj_arm.mem_id >= MEM_ID_METER) &&
      (inject_offset < MEM_ID_W'(BANKS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int writer = 0; writer < LANES; writer++) result_record_r[writer].valid <= 1'b0;
      for (int lane = 0; lane < LANES; lane++) rsp_r[lane] <= '0;
      for (int bank = 0; bank < BANKS; bank++) report_r[bank] <= '0;
      command_rsp_r <= '0;
      sweep_passes_r <= '0;
      inject_r <= 1'b0;
    end else begin
      result_record_r <= loop_record;

      for (int lane = 0; lane < LANES; lane++) begin
        rsp_r[lane] <= '0;
        if (loop_op_r == OP_NONE && loop_metered_r[lane]) begin
          if (fail[lane]) begin
            rsp_r[lane].uncorrectable <= 1'b1;
          end else begin
            rsp_r[lane].color <= loop_color[lane];
            rsp_r[lane].drop  <= (loop_color[lane] == COLOR_RED) && loop_red_drop_r[lane];
          end
        end
      end

      // only a key, sweep step or read command that used the memory's row reports
      for (int bank = 0; bank < BANKS; bank++) begin
        logic error;
        logic key_used;
        logic op_used;
        error = loop_corrected_r[bank] || loop_uncorrectable_r[bank];
        key_used = (loop_op_r == OP_NONE) && loop_metered_r[bank%LANES] && memory_used[bank%LANES];
        op_used = (loop_op_r == OP_SWEEP ||
                   (loop_op_r == OP_COMMAND && command_op_r == METER_OP_READ)) && memory_used[0];
        report_r[bank] <= '0;
        if (error && (key_used || op_used)) begin
          report_r[bank].valid <= 1'b1;
          report_r[bank].uncorrectable <= loop_uncorrectable_r[bank];
          report_r[bank].sweep <= (loop_op_r != OP_NONE);
          report_r[bank].bank <= METER_BANK_W'(bank);
          report_r[bank].row <= RULE_ID_W'(key_used ? loop_rule_r[bank%LANES] : loop_rule_r[0]);
        end
      end

      command_rsp_r <= '0;
      if (loop_op_r == OP_COMMAND) begin
        command_rsp_r.done <= 1'b1;
        command_rsp_r.row <= op_row;
        command_rsp_r.uncorrectable <= (command_op_r == METER_OP_READ) && memory_used[0] &&
            any_uncorrectable;
      end

      if (loop_op_r == OP_SWEEP && loop_rule_r[0] == LAST_RULE) begin
        sweep_passes_r <= sweep_passes_r + 1'b1;
      end

      inject_r <= inject;
    end
  end

  always_ff @(posedge i_clk) begin
    if (inject) begin
      inject_bank_r <= METER_BANK_W'(inject_offset);
      inject_two_r  <= i_inj_arm.two;
      inject_pos0_r <= i_inj_arm.pos0;
      inject_pos1_r <= i_inj_arm.pos1;
    end
  end

  assign command_done = command_rsp_r.done;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_rsp
    assign o_rsp[lane] = rsp_r[lane];
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_report
    assign o_report[bank] = report_r[bank];
  end

  assign o_cmd_rsp = command_rsp_r;
  assign o_sweep_passes = sweep_passes_r;
  assign o_inj_taken = inject_r;

  // write stage and the slot after it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int writer = 0; writer < LANES; writer++) begin
        write_record_r[writer].valid   <= 1'b0;
        written_record_r[writer].valid <= 1'b0;
      end
    end else begin
      write_record_r   <= result_record_r;
      written_record_r <= write_record_r;
    end
  end

  // memory
  logic write[LANES];
  logic [RULE_BITS-1:0] write_rule[LANES];
  logic [DATA_W-1:0] write_data[LANES];
  logic [CW-1:0] flip[BANKS];

  always_comb begin
    for (int writer = 0; writer < LANES; writer++) begin
      write[writer] = result_record_r[writer].valid;
      write_rule[writer] = result_record_r[writer].rule;
      write_data[writer] = DATA_W'({
        result_record_r[writer].state.tags[writer], result_record_r[writer].state.row
      });
    end
    for (int bank = 0; bank < BANKS; bank++) begin
      flip[bank] = '0;
      if (inject_r && inject_bank_r == METER_BANK_W'(bank)) begin
        flip[bank] = (CW'(1) << inject_pos0_r) | (inject_two_r ? (CW'(1) << inject_pos1_r) : '0);
      end
    end
  end

  sk_meter_mem #(
      .RULES(RULES),
      .LANES(LANES)
  ) u_mem (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_init_done    (init_done),
      .i_read         (read),
      .i_read_rule    (read_rule),
      .o_row          (memory_row),
      .o_tags         (memory_tags),
      .o_corrected    (memory_corrected),
      .o_uncorrectable(memory_uncorrectable),
      .i_write        (write),
      .i_write_rule   (write_rule),
      .i_write_data   (write_data),
      .i_flip         (flip)
  );

  assign o_init_done = init_done;

  if (LANES < 1 || LANES > MAX_LANES) begin : g_lanes_check
    $error("meters take 1 or 2 lanes, not %0d", LANES);
  end

  if (RULE_BITS > RULE_ID_W) begin : g_rule_id_check
    $error("%0d rules do not fit a %0d-bit rule ID", RULES, RULE_ID_W);
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  // Every row as the updates up to the loop stage left it, for the forwarding
  // check. A row whose repair was refused keeps a faulty bank and is not
  // checked until a command or the sweep has written every bank.
  state_t shadow_r [RULES];
  logic   unknown_r[RULES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int rule = 0; rule < RULES; rule++) begin
        shadow_r[rule]  <= '0;
        unknown_r[rule] <= 1'b0;
      end
    end else begin
      for (int writer = 0; writer < LANES; writer++) begin
        if (loop_record[writer].valid)
          shadow_r[loop_record[writer].rule] <= loop_record[writer].state;
      end
      if (loop_op_r != OP_NONE && loop_record[0].valid) unknown_r[loop_rule_r[0]] <= 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (repair_refused[lane]) unknown_r[loop_rule_r[lane]] <= 1'b1;
      end
    end
  end

  logic [LANES-1:0] lane_current;
  logic [LANES-1:0] lane_checked;
  logic [LANES-1:0] lane_class_valid;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_checked[lane] = (loop_op_r == OP_NONE) ?
          loop_metered_r[lane] && !fail[lane] && !(lane > 0 && loop_paired_r && fail[0]) :
          (lane == 0) && !(memory_used[0] && any_uncorrectable);
      lane_current[lane] = !lane_checked[lane] || unknown_r[loop_rule_r[lane]] ||
          current[lane] == shadow_r[loop_rule_r[lane]];
      lane_class_valid[lane] = !i_class[lane].metered || (correct_key_r[lane] &&
                                                         i_class[lane].rate_class != '0);
    end
  end

  // each finish value of a written sweep row as kept, or moved up to the clock
  // of a key in the step's place when it lags by more than the re-base lag
  logic [METER_W-1:0] place_peak_clock_r[METER_PROFILES];
  logic [METER_W-1:0] place_commit_clock_r[METER_PROFILES];
  meter_row_t swept_row;

  always_ff @(posedge i_clk) begin
    for (int k = 0; k < METER_PROFILES; k++) begin
      if (!i_rst_n) begin
        place_peak_clock_r[k]   <= '0;
        place_commit_clock_r[k] <= '0;
      end else begin
        place_peak_clock_r[k]   <= o_peak_clock[k];
        place_commit_clock_r[k] <= o_commit_clock[k];
      end
    end
  end

  function automatic logic [METER_W-1:0] swept(logic [METER_W-1:0] finish,
                                               logic [METER_W-1:0] clock, logic live);
    logic [METER_W-1:0] behind;
    behind = clock - finish;
    if (live && behind > METER_W'(METER_REBASE_LAG) && !behind[METER_W-1]) return clock;
    return finish;
  endfunction

  always_comb begin
    swept_row = current[0].row;
    swept_row.peak_finish = swept(
      current[0].row.peak_finish,
      place_peak_clock_r[current[0].row.rate_class],
      current[0].row.rate_class != '0
    );
    swept_row.commit_finish = swept(
      current[0].row.commit_finish,
      place_commit_clock_r[current[0].row.rate_class],
      current[0].row.rate_class != '0
    );
  end

  a_sweep_rebase :
  assert property (disable iff (!i_rst_n) loop_op_r == OP_SWEEP && loop_record[0].valid &&
      !any_uncorrectable |-> op_row == swept_row);

  a_sweep_full_on_uncorrectable :
  assert property (disable iff (!i_rst_n) loop_op_r == OP_SWEEP && loop_record[0].valid &&
      any_uncorrectable |-> op_row == FULL_ROW);

  a_key_after_init :
  assert property (disable iff (!i_rst_n) |key_read |-> init_done);

  a_class_with_request :
  assert property (disable iff (!i_rst_n) &lane_class_valid);

  a_command_held :
  assert property (disable iff (!i_rst_n)
      i_rst_n && i_cmd.valid && !o_cmd_ready |=> i_cmd.valid && $stable(
      i_cmd
  ));

  a_one_slot_kind :
  assert property (disable iff (!i_rst_n) loop_op_r != OP_NONE |-> loop_metered_r == '0);

  a_repair_takes_entry :
  assert property (disable iff (!i_rst_n) loop_op_r == OP_REPAIR |-> !memory_used[0]);

  a_paired_lane_reads_nothing :
  assert property (disable iff (!i_rst_n) loop_paired_r |-> !memory_used[LANES-1] &&
      loop_use_base_r[LANES-1] == loop_use_base_r[0]);

  a_no_update_during_init :
  assert property (disable iff (!i_rst_n) !init_done |-> loop_record[0].valid == 1'b0 &&
      loop_record[LANES-1].valid == 1'b0 && loop_op_r == OP_NONE);

  a_injection_named_bank :
  assert property (disable iff (!i_rst_n) inject |-> inject_offset < MEM_ID_W'(BANKS));

  // a new entry takes its row from the failed beat's update in the next cycle
  logic held_before_r[METER_REPAIRS];
  logic [RULE_BITS-1:0] rule_before_r[METER_REPAIRS];

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < METER_REPAIRS; entry++) begin
      if (!i_rst_n) begin
        held_before_r[entry] <= 1'b0;
        rule_before_r[entry] <= '0;
      end else begin
        held_before_r[entry] <= repair_held[entry];
        rule_before_r[entry] <= repair_rule[entry];
      end
    end
  end

  for (genvar entry = 0; entry < METER_REPAIRS; entry++) begin : g_entry_check
    logic filled;
    assign filled = repair_held[entry] &&
        !(held_before_r[entry] && rule_before_r[entry] == repair_rule[entry]);

    a_entry_loaded :
    assert property (disable iff (!i_rst_n) $past(
        i_rst_n
    ) && filled |-> hits(
        result_record_r[0].valid, result_record_r[0].rule, repair_rule[entry]
    ) || hits(
        result_record_r[LANES-1].valid, result_record_r[LANES-1].rule, repair_rule[entry]
    ));
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    a_select_one_hot :
    assert property (disable iff (!i_rst_n) $onehot0(previous_select[lane]));

    // only the row that the lane takes is nonzero
    a_one_row_taken :
    assert property (disable iff (!i_rst_n) $past(
        i_rst_n
    ) |-> (loop_use_base_r[lane] ? (loop_feed_r[lane][0] == '0 &&
                                    loop_feed_r[lane][LANES-1] == '0) : loop_base_r[lane] == '0));

    // the newest row of every update reaches the loop, in key order
    a_forward_current :
    assert property (disable iff (!i_rst_n) lane_current[lane]);

    a_response_from_meter :
    assert property (disable iff (!i_rst_n)
        o_rsp[lane] != '0 |-> o_rsp[lane].color != color_e'(2'd3) &&
        (!$past(
        i_rst_n
    ) || $past(
        loop_metered_r[lane]
    )));
  end
`endif

endmodule
