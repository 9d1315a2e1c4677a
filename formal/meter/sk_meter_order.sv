module sk_meter_order
  import sk_pkg::*;
#(
    parameter int RULES = 32768,
    parameter int LANES = 1,
    parameter int PROFILES_USED = METER_PROFILES - 1
) (
    input logic                         i_clk,
    input logic                         i_rst_n,
    input meter_req_t                   i_req         [         LANES],
    input meter_class_t                 i_class       [         LANES],
    input meter_rsp_t                   o_rsp         [         LANES],
    input meter_profile_t               i_profiles    [METER_PROFILES],
    input logic                         i_apply,
    input logic                         o_apply_ready,
    input logic           [METER_W-1:0] o_peak_clock  [METER_PROFILES],
    input logic           [METER_W-1:0] o_commit_clock[METER_PROFILES],
    input meter_cmd_t                   i_cmd,
    input logic                         o_cmd_ready,
    input meter_cmd_rsp_t               o_cmd_rsp,
    input inj_arm_t                     i_inj_arm,
    input logic                         o_inj_taken
);

  localparam int ROW_BITS = RULES > 1 ? $clog2(RULES) : 1;
  localparam int REQ_DELAY = STAGE_RESULT - STAGE_ACTION;
  localparam int CLASS_DELAY = STAGE_RESULT - STAGE_SELECT;
  localparam int CLOCK_DELAY = STAGE_RESULT - STAGE_METER_BOUNDS;
  localparam int APPLY_DELAY = STAGE_RESULT + 1;
  localparam int APPLY_WAIT_W = $clog2(APPLY_DELAY + 1);
  localparam int BANKS = LANES * LANES;
  localparam meter_row_t FULL_ROW = '0;
  // The shadow takes a lagging row a little before the sweep's threshold, because the
  // sweep reads the clocks a few cycles apart from the shadow and the shadow's own
  // scan visits a row only once in RULES cycles.
  localparam logic [METER_W-1:0] REBASE_LAG = METER_W'(METER_REBASE_LAG - (1 << 24));
  localparam logic [METER_W-1:0] HALF = METER_W'(1) << (METER_W - 1);
  localparam logic [METER_W-1:0] WRAP_LAG = HALF - (METER_W'(1) << (METER_W - 3));

  typedef logic [ROW_BITS-1:0] row_index_t;

  localparam bit ROWS_POWER_OF_TWO = RULES == 1 << ROW_BITS;

  function automatic row_index_t row_of(logic [RULE_ID_W-1:0] rule_id);
    return ROWS_POWER_OF_TWO ? row_index_t'(rule_id) : row_index_t'(rule_id % RULES);
  endfunction

  // x <= y modulo 2**METER_W
  function automatic logic mod_le(logic [METER_W-1:0] x, logic [METER_W-1:0] y);
    logic [METER_W-1:0] difference;
    difference = y - x;
    return !difference[METER_W-1];
  endfunction

  typedef struct packed {
    color_e     color;
    meter_row_t row;
  } update_t;

  // one metered key applied to its row with the specification's arithmetic
  function automatic update_t apply_key(
      meter_row_t row, logic [RATE_CLASS_W-1:0] rate_class, logic [FRAME_W-1:0] length,
      logic [METER_W-1:0] peak_clock, logic [METER_W-1:0] commit_clock,
      logic [METER_BURST_W-1:0] peak_burst, logic [METER_BURST_W-1:0] commit_burst);
    logic [METER_W-1:0] peak;
    logic [METER_W-1:0] commit;
    logic [METER_W-1:0] frame;
    logic peak_lags;
    logic commit_lags;
    logic peak_pass;
    logic commit_pass;
    meter_row_t next;
    color_e color;

    frame = METER_W'(length);
    if (row.rate_class != rate_class) begin
      peak   = peak_clock;
      commit = commit_clock;
    end else begin
      peak   = row.peak_finish;
      commit = row.commit_finish;
    end

    peak_lags = mod_le(peak, peak_clock);
    commit_lags = mod_le(commit, commit_clock);
    peak_pass = peak_lags ? frame <= METER_W'(peak_burst) :
        mod_le(peak, peak_clock + METER_W'(peak_burst) - frame);
    commit_pass = commit_lags ? frame <= METER_W'(commit_burst) :
        mod_le(commit, commit_clock + METER_W'(commit_burst) - frame);

    next.rate_class = rate_class;
    next.peak_finish = peak;
    next.commit_finish = commit;
    if (!peak_pass) begin
      color = COLOR_RED;
    end else if (commit_pass) begin
      color = COLOR_GREEN;
      next.peak_finish = (peak_lags ? peak_clock : peak) + frame;
      next.commit_finish = (commit_lags ? commit_clock : commit) + frame;
    end else begin
      color = COLOR_YELLOW;
      next.peak_finish = (peak_lags ? peak_clock : peak) + frame;
    end
    return '{color: color, row: next};
  endfunction

  // key lines from the action read to the result stage
  meter_req_t   req_line_r  [LANES][  REQ_DELAY];
  meter_class_t class_line_r[LANES][CLASS_DELAY];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int stage = 0; stage < REQ_DELAY; stage++) req_line_r[lane][stage] <= '0;
        for (int stage = 0; stage < CLASS_DELAY; stage++) class_line_r[lane][stage] <= '0;
      end
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        req_line_r[lane][0]   <= i_req[lane];
        class_line_r[lane][0] <= i_class[lane];
        for (int stage = 1; stage < REQ_DELAY; stage++) begin
          req_line_r[lane][stage] <= req_line_r[lane][stage-1];
        end
        for (int stage = 1; stage < CLASS_DELAY; stage++) begin
          class_line_r[lane][stage] <= class_line_r[lane][stage-1];
        end
      end
    end
  end

  // profiles in force at the result stage: an apply takes effect for keys accepted
  // after it, which reach the result stage APPLY_DELAY cycles later
  meter_profile_t staged_r[METER_PROFILES];
  meter_profile_t current_r[METER_PROFILES];
  logic [APPLY_WAIT_W-1:0] apply_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apply_wait_r <= '0;
      for (int k = 0; k < METER_PROFILES; k++) begin
        staged_r[k]  <= '0;
        current_r[k] <= '0;
      end
    end else begin
      if (i_apply) begin
        apply_wait_r <= APPLY_WAIT_W'(APPLY_DELAY - 1);
        for (int k = 1; k <= PROFILES_USED; k++) staged_r[k] <= i_profiles[k];
      end else if (apply_wait_r != '0) begin
        apply_wait_r <= apply_wait_r - 1'b1;
      end
      if (apply_wait_r == APPLY_WAIT_W'(1)) begin
        for (int k = 1; k <= PROFILES_USED; k++) current_r[k] <= staged_r[k];
      end
    end
  end

  // clocks of the keys at the result stage
  logic [METER_ACC_W-1:0] peak_acc_r[METER_PROFILES];
  logic [METER_ACC_W-1:0] commit_acc_r[METER_PROFILES];
  logic [METER_W-1:0] peak_clock[METER_PROFILES];
  logic [METER_W-1:0] commit_clock[METER_PROFILES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int k = 0; k < METER_PROFILES; k++) begin
        peak_acc_r[k]   <= '0;
        commit_acc_r[k] <= '0;
      end
    end else begin
      for (int k = 1; k <= PROFILES_USED; k++) begin
        peak_acc_r[k]   <= peak_acc_r[k] + METER_ACC_W'(current_r[k].peak_rate);
        commit_acc_r[k] <= commit_acc_r[k] + METER_ACC_W'(current_r[k].commit_rate);
      end
    end
  end

  always_comb begin
    for (int k = 0; k < METER_PROFILES; k++) begin
      peak_clock[k]   = peak_acc_r[k][METER_FRAC_W+:METER_W];
      commit_clock[k] = commit_acc_r[k][METER_FRAC_W+:METER_W];
    end
  end

  // the clock ports lead the result stage by CLOCK_DELAY cycles
  logic [METER_W-1:0] peak_port_r[CLOCK_DELAY][METER_PROFILES];
  logic [METER_W-1:0] commit_port_r[CLOCK_DELAY][METER_PROFILES];
  logic [CLOCK_DELAY-1:0] port_valid_r;
  logic clocks_match;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) port_valid_r <= '0;
    else port_valid_r <= {port_valid_r[CLOCK_DELAY-2:0], 1'b1};
    peak_port_r[0]   <= o_peak_clock;
    commit_port_r[0] <= o_commit_clock;
    for (int stage = 1; stage < CLOCK_DELAY; stage++) begin
      peak_port_r[stage]   <= peak_port_r[stage-1];
      commit_port_r[stage] <= commit_port_r[stage-1];
    end
  end

  always_comb begin
    clocks_match = 1'b1;
    for (int k = 1; k <= PROFILES_USED; k++) begin
      if (peak_port_r[CLOCK_DELAY-1][k] != peak_clock[k]) clocks_match = 1'b0;
      if (commit_port_r[CLOCK_DELAY-1][k] != commit_clock[k]) clocks_match = 1'b0;
    end
  end

  // the command taken and not yet executed
  meter_cmd_t cmd_r;
  logic cmd_pending_r;
  logic cmd_taken;

  assign cmd_taken = i_cmd.valid && o_cmd_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_pending_r <= 1'b0;
    end else begin
      if (cmd_taken) cmd_pending_r <= 1'b1;
      else if (o_cmd_rsp.done) cmd_pending_r <= 1'b0;
    end
    if (cmd_taken) cmd_r <= i_cmd;
  end

  // An injected write may leave a row that the sweep rewrites unseen, so a row written
  // near an injection is left unchecked until a clean write. A row with a corrupt bank
  // may fail a key that reads it until then.
  logic inject_now;
  logic inject_r;

  assign inject_now = o_inj_taken || (i_inj_arm.armed && i_inj_arm.mem_id >= MEM_ID_METER &&
      i_inj_arm.mem_id < MEM_ID_METER + MEM_ID_W'(BANKS));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) inject_r <= 1'b0;
    else inject_r <= inject_now;
  end

  // keys at the result stage
  meter_req_t key_req[LANES];
  meter_class_t key_class[LANES];
  logic [LANES-1:0] key_metered;
  row_index_t key_row[LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      key_req[lane] = req_line_r[lane][REQ_DELAY-1];
      key_class[lane] = class_line_r[lane][CLASS_DELAY-1];
      key_metered[lane] = key_class[lane].metered;
      key_row[lane] = row_of(key_req[lane].rule_id);
    end
  end

  // the shadow: one row per meter, updated one update at a time in key order
  typedef struct packed {
    meter_row_t row;
    logic       unknown;
    logic       faulty;
    logic       rebased;
  } entry_t;

  // Each cycle changes at most the row that the lag scan visits, the command's row
  // and each key's row, so the changes are kept as slots written in order rather
  // than as a copy of the whole shadow, which a full-size bench could not afford.
  localparam int SCAN_SLOT = 0;
  localparam int COMMAND_CHECK_SLOT = 1;
  localparam int COMMAND_SLOT = 2;
  localparam int KEY_SLOT = 3;
  localparam int SLOTS = KEY_SLOT + 2 * LANES;

  entry_t shadow_r[RULES];
  row_index_t scan_r;
  logic [SLOTS-1:0] slot_valid;
  row_index_t slot_index[SLOTS];
  entry_t slot_entry[SLOTS];

  color_e expected_color[LANES];
  logic [LANES-1:0] key_ok;
  logic [LANES-1:0] key_unknown;
  logic [LANES-1:0] key_faulty;
  logic read_ok;
  row_index_t cmd_row;

  assign cmd_row = row_of(cmd_r.rule_id);

  // Near the sweep's lag threshold a finish value moves to its clock, as the sweep will
  // move it, which changes no color. Close to half the modulus the row is left
  // unchecked instead, because a row that the sweep has not reached then reads as
  // leading.
  function automatic entry_t rebase(entry_t entry, logic [METER_W-1:0] peak,
                                    logic [METER_W-1:0] commit);
    logic [METER_W-1:0] peak_lag;
    logic [METER_W-1:0] commit_lag;
    peak_lag   = peak - entry.row.peak_finish;
    commit_lag = commit - entry.row.commit_finish;
    if (entry.row.rate_class != '0) begin
      if (peak_lag > REBASE_LAG && peak_lag < WRAP_LAG) begin
        entry.row.peak_finish = peak;
        entry.rebased = 1'b1;
      end
      if (commit_lag > REBASE_LAG && commit_lag < WRAP_LAG) begin
        entry.row.commit_finish = commit;
        entry.rebased = 1'b1;
      end
      if ((peak_lag >= WRAP_LAG && peak_lag < HALF) ||
          (commit_lag >= WRAP_LAG && commit_lag < HALF)) begin
        entry.unknown = 1'b1;
      end
    end
    return entry;
  endfunction

  // rows that differ only in finish values at or behind their clocks
  function automatic logic same_colors(meter_row_t a, meter_row_t b, logic [METER_W-1:0] peak,
                                       logic [METER_W-1:0] commit);
    return a.rate_class == b.rate_class &&
        (a.peak_finish == b.peak_finish ||
         (mod_le(a.peak_finish, peak) && mod_le(b.peak_finish, peak))) &&
        (a.commit_finish == b.commit_finish ||
         (mod_le(a.commit_finish, commit) && mod_le(b.commit_finish, commit)));
  endfunction

  always_comb begin
    logic [METER_W-1:0] peak;
    logic [METER_W-1:0] commit;
    meter_row_t row;
    meter_profile_t profile;
    update_t update;
    entry_t entry;
    row_index_t q;
    int slot;

    slot_valid = '0;
    for (int s = 0; s < SLOTS; s++) begin
      slot_index[s] = '0;
      slot_entry[s] = '0;
    end
    key_ok = '1;
    key_unknown = '0;
    key_faulty = '0;
    read_ok = 1'b1;

    // lag scan, one row a cycle
    entry = shadow_r[scan_r];
    peak = entry.row.rate_class <= PROFILES_USED ? peak_clock[entry.row.rate_class] : '0;
    commit = entry.row.rate_class <= PROFILES_USED ? commit_clock[entry.row.rate_class] : '0;
    slot_valid[SCAN_SLOT] = 1'b1;
    slot_index[SCAN_SLOT] = scan_r;
    slot_entry[SCAN_SLOT] = rebase(entry, peak, commit);

    // a command executed in the cycle before its done
    if (cmd_pending_r && o_cmd_rsp.done) begin
      q = cmd_row;
      entry = shadow_r[q];
      for (int s = 0; s < COMMAND_CHECK_SLOT; s++) begin
        if (slot_valid[s] && slot_index[s] == q) entry = slot_entry[s];
      end
      peak = entry.row.rate_class <= PROFILES_USED ? peak_clock[entry.row.rate_class] : '0;
      commit = entry.row.rate_class <= PROFILES_USED ? commit_clock[entry.row.rate_class] : '0;
      entry = rebase(entry, peak, commit);
      slot_valid[COMMAND_CHECK_SLOT] = 1'b1;
      slot_index[COMMAND_CHECK_SLOT] = q;
      slot_entry[COMMAND_CHECK_SLOT] = entry;
      row = entry.row;
      case (cmd_r.op)
        METER_OP_READ: begin
          if (o_cmd_rsp.uncorrectable) begin
            read_ok = entry.faulty && o_cmd_rsp.row == FULL_ROW;
            entry.row = FULL_ROW;
            entry.unknown = 1'b0;
            entry.rebased = 1'b0;
          end else begin
            read_ok = entry.unknown || o_cmd_rsp.row == row ||
                (entry.rebased && same_colors(o_cmd_rsp.row, row, peak, commit));
          end
        end
        METER_OP_WRITE, METER_OP_RESET: begin
          entry.row = cmd_r.op == METER_OP_WRITE ? cmd_r.row : FULL_ROW;
          entry.unknown = inject_now || inject_r;
          entry.faulty = inject_now || inject_r;
          entry.rebased = 1'b0;
        end
        default: read_ok = 1'b0;
      endcase
      slot_valid[COMMAND_SLOT] = 1'b1;
      slot_index[COMMAND_SLOT] = q;
      slot_entry[COMMAND_SLOT] = entry;
    end

    // metered keys in lane order, each on the row that the one before left
    for (int lane = 0; lane < LANES; lane++) begin
      expected_color[lane] = COLOR_GREEN;
      if (key_metered[lane]) begin
        q = key_row[lane];
        slot = KEY_SLOT + 2 * lane;
        entry = shadow_r[q];
        for (int s = 0; s < SLOTS; s++) begin
          if (s < slot && slot_valid[s] && slot_index[s] == q) entry = slot_entry[s];
        end
        peak = entry.row.rate_class <= PROFILES_USED ? peak_clock[entry.row.rate_class] : '0;
        commit = entry.row.rate_class <= PROFILES_USED ? commit_clock[entry.row.rate_class] : '0;
        entry = rebase(entry, peak, commit);
        slot_valid[slot] = 1'b1;
        slot_index[slot] = q;
        slot_entry[slot] = entry;

        if (key_class[lane].rate_class <= PROFILES_USED) begin
          peak = peak_clock[key_class[lane].rate_class];
          commit = commit_clock[key_class[lane].rate_class];
          profile = current_r[key_class[lane].rate_class];
        end else begin
          peak = '0;
          commit = '0;
          profile = '0;
        end
        update = apply_key(
          entry.row,
          key_class[lane].rate_class,
          key_req[lane].frame_length,
          peak,
          commit,
          profile.peak_burst,
          profile.commit_burst
        );
        expected_color[lane] = update.color;
        key_unknown[lane] = entry.unknown;
        key_faulty[lane] = entry.faulty;
        // With two lanes a failure that finds both repair entries held leaves the
        // faulty bank, and the other lane may then take the other writer's older row.
        if (o_rsp[lane].uncorrectable) begin
          key_ok[lane]  = entry.faulty;
          entry.row     = FULL_ROW;
          entry.unknown = LANES > 1;
          entry.rebased = 1'b0;
        end else begin
          key_ok[lane] = entry.unknown || (o_rsp[lane].color == update.color &&
              o_rsp[lane].drop == (update.color == COLOR_RED && profile.red_drop));
          entry.row = update.row;
          if (update.color == COLOR_GREEN) entry.rebased = 1'b0;
        end
        slot_valid[slot+1] = 1'b1;
        slot_index[slot+1] = q;
        slot_entry[slot+1] = entry;
      end
    end
  end

  // the slots land in order, so the last change of a row wins
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int r = 0; r < RULES; r++) shadow_r[r] <= '0;
      scan_r <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) if (slot_valid[s]) shadow_r[slot_index[s]] <= slot_entry[s];
      scan_r <= scan_r == row_index_t'(RULES - 1) ? '0 : scan_r + 1'b1;
    end
  end

  // input rules
  logic [LANES-1:0] class_valid;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      class_valid[lane] = !i_class[lane].metered ||
          (req_line_r[lane][STAGE_SELECT-STAGE_ACTION-1].valid && i_class[lane].rate_class != '0);
    end
  end

  a_class_after_request :
  assert property (@(posedge i_clk) i_rst_n !== 1'b1 || &class_valid);

  a_apply_when_ready :
  assert property (@(posedge i_clk) i_rst_n !== 1'b1 || !i_apply || o_apply_ready);

  a_one_command :
  assert property (@(posedge i_clk) i_rst_n !== 1'b1 || !(i_cmd.valid && cmd_pending_r));

  // the meter's own timing
  a_apply_spacing :
  assert property (@(posedge i_clk) i_rst_n !== 1'b1 || !(o_apply_ready && apply_wait_r != '0));

  a_done_after_command :
  assert property (@(posedge i_clk) i_rst_n !== 1'b1 || !o_cmd_rsp.done || cmd_pending_r);

  a_command_between_keys :
  assert property (@(posedge i_clk) i_rst_n !== 1'b1 || !o_cmd_rsp.done || key_metered == '0);

  a_clocks :
  assert property (@(posedge i_clk) i_rst_n !== 1'b1 || !port_valid_r[CLOCK_DELAY-1] || clocks_match);

  // every update reads the latest state of its row
  a_key_color :
  assert property (@(posedge i_clk) i_rst_n !== 1'b1 || &key_ok);

  a_read_row :
  assert property (@(posedge i_clk) i_rst_n !== 1'b1 || read_ok);

`ifndef FORMAL
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_lane_color :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
        key_metered[lane] && !o_rsp[lane].uncorrectable && !key_unknown[lane] |->
        o_rsp[lane].color == expected_color[lane]);

    a_lane_error :
    assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
        key_metered[lane] && o_rsp[lane].uncorrectable |-> key_faulty[lane]);
  end

  a_read_latest :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      o_cmd_rsp.done && cmd_r.op == METER_OP_READ |-> read_ok);

  a_apply_quiet :
  assert property (@(posedge i_clk) disable iff (i_rst_n !== 1'b1)
      i_rst_n && i_apply |=> !o_apply_ready [* APPLY_DELAY - 1]);
`endif

endmodule
