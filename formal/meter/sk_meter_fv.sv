module sk_meter_fv
  import sk_pkg::*;
#(
    parameter int RULES = 4,
    parameter int LANES = 1,
    parameter int PROFILES_USED = 2,
    parameter bit APPLY = 0,
    parameter int FRAME_BITS = 1,
    parameter int FINISH_BITS = 1
) (
    input logic                                i_clk,
    input logic                                i_rst_n,
    input meter_req_t     [         LANES-1:0] i_req,
    input meter_class_t   [         LANES-1:0] i_class,
    input meter_profile_t [METER_PROFILES-1:0] i_profiles,
    input logic                                i_apply,
    input meter_cmd_t                          i_cmd,
    input logic                                i_sweep_enable,
    input inj_arm_t                            i_inj_arm
);

  localparam int ROW_BITS = RULES > 1 ? $clog2(RULES) : 1;
  localparam int REQ_DELAY = STAGE_RESULT - STAGE_ACTION;
  localparam int CLASS_DELAY = STAGE_RESULT - STAGE_SELECT;
  localparam int DISTANCES = METER_WINDOW + 1;

  // Two fixed profiles, applied once as early as the meter takes them, keep the
  // clocks and bursts constant for the solver. Profile 1 refills at one byte a
  // cycle in its peak bucket and half a byte in its committed bucket, and
  // profile 2 never refills, so frames of up to seven bytes cross both bursts of
  // either within a few keys.
  function automatic meter_profile_t profile_of(int k);
    meter_profile_t profile;
    profile = '0;
    if (k == 1) begin
      profile.peak_rate = METER_RATE_W'(1) << METER_FRAC_W;
      profile.commit_rate = METER_RATE_W'(1) << (METER_FRAC_W - 1);
      profile.peak_burst = METER_BURST_W'(12);
      profile.commit_burst = METER_BURST_W'(6);
      profile.red_drop = 1'b1;
    end else if (k == 2) begin
      profile.peak_burst   = METER_BURST_W'(9);
      profile.commit_burst = METER_BURST_W'(4);
    end
    return profile;
  endfunction

  // rows are taken from the low rule ID bits
  if (RULES != 1 << ROW_BITS) $error("RULES must be a power of two");

  meter_req_t req[LANES];
  meter_class_t rate_class[LANES];
  meter_rsp_t rsp[LANES];
  meter_profile_t profiles[METER_PROFILES];
  logic init_done;
  logic apply_ready;
  logic [METER_W-1:0] peak_clock[METER_PROFILES];
  logic [METER_W-1:0] commit_clock[METER_PROFILES];
  logic cmd_ready;
  meter_cmd_rsp_t cmd_rsp;
  logic [31:0] sweep_passes;
  logic inj_taken;
  meter_report_t report[LANES*LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      req[lane] = i_req[lane];
      rate_class[lane] = i_class[lane];
    end
    for (int k = 0; k < METER_PROFILES; k++) profiles[k] = i_profiles[k];
  end

  sk_meter #(
      .RULES(RULES),
      .LANES(LANES)
  ) u_meter (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .o_init_done   (init_done),
      .i_req         (req),
      .i_class       (rate_class),
      .o_rsp         (rsp),
      .i_profiles    (profiles),
      .i_apply       (i_apply),
      .o_apply_ready (apply_ready),
      .o_peak_clock  (peak_clock),
      .o_commit_clock(commit_clock),
      .i_cmd         (i_cmd),
      .o_cmd_ready   (cmd_ready),
      .o_cmd_rsp     (cmd_rsp),
      .i_sweep_enable(i_sweep_enable),
      .o_sweep_passes(sweep_passes),
      .i_inj_arm     (i_inj_arm),
      .o_inj_taken   (inj_taken),
      .o_report      (report)
  );

  sk_meter_order #(
      .RULES        (RULES),
      .LANES        (LANES),
      .PROFILES_USED(PROFILES_USED)
  ) u_order (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req         (req),
      .i_class       (rate_class),
      .o_rsp         (rsp),
      .i_profiles    (profiles),
      .i_apply       (i_apply),
      .o_apply_ready (apply_ready),
      .o_peak_clock  (peak_clock),
      .o_commit_clock(commit_clock),
      .i_cmd         (i_cmd),
      .o_cmd_ready   (cmd_ready),
      .o_cmd_rsp     (cmd_rsp),
      .i_inj_arm     (i_inj_arm),
      .o_inj_taken   (inj_taken)
  );

  // request valid bits up to the select stage, and the command held by the control port
  logic [LANES-1:0] req_valid_r[STAGE_SELECT-STAGE_ACTION];
  logic cmd_pending_r;
  logic cmd_waiting_r;
  meter_cmd_t cmd_held_r;
  meter_cmd_t cmd_taken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < STAGE_SELECT - STAGE_ACTION; stage++) req_valid_r[stage] <= '0;
      cmd_pending_r <= 1'b0;
      cmd_waiting_r <= 1'b0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) req_valid_r[0][lane] <= i_req[lane].valid;
      for (int stage = 1; stage < STAGE_SELECT - STAGE_ACTION; stage++) begin
        req_valid_r[stage] <= req_valid_r[stage-1];
      end
      if (i_cmd.valid && cmd_ready) cmd_pending_r <= 1'b1;
      else if (cmd_rsp.done) cmd_pending_r <= 1'b0;
      cmd_waiting_r <= i_cmd.valid && !cmd_ready;
    end
    cmd_held_r <= i_cmd;
    if (i_cmd.valid && cmd_ready) cmd_taken_r <= i_cmd;
  end

`ifdef FORMAL
  // one reset, then the rules of the lanes, the control registers and the ECC unit
  localparam int AGE_W = $clog2(STAGE_ACTION + 2);

  logic started_r = 1'b0;
  logic applied_r;
  logic [AGE_W-1:0] apply_age_r;
  logic keys_open;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    if (!i_rst_n) begin
      applied_r   <= 1'b0;
      apply_age_r <= '0;
    end else begin
      if (i_apply) applied_r <= 1'b1;
      if (applied_r && !keys_open) apply_age_r <= apply_age_r + 1'b1;
    end
  end

  // keys and commands after the apply, so that every key sees the fixed profiles
  assign keys_open = !APPLY || apply_age_r == AGE_W'(STAGE_ACTION);

  always_comb begin
    assume (i_rst_n == started_r);
    for (int lane = 0; lane < LANES; lane++) begin
      if (i_req[lane].valid) assume (init_done && keys_open);
      if (i_class[lane].metered) begin
        assume (req_valid_r[STAGE_SELECT-STAGE_ACTION-1][lane]);
        assume (i_class[lane].rate_class != '0);
        assume (i_class[lane].rate_class <= PROFILES_USED);
      end
    end
    for (int k = 0; k < METER_PROFILES; k++) assume (i_profiles[k] == profile_of(k));
    assume (i_apply == (APPLY && apply_ready && !applied_r));
    for (int lane = 0; lane < LANES; lane++) begin
      assume (i_req[lane].frame_length[FRAME_W-1:FRAME_BITS] == '0);
      assume (i_req[lane].rule_id < RULE_ID_W'(2 * RULES));
    end
    assume (i_cmd.row.rate_class < RATE_CLASS_W'(PROFILES_USED + 2));
    assume (i_cmd.row.peak_finish[METER_W-1:FINISH_BITS] == '0);
    assume (i_cmd.row.commit_finish[METER_W-1:FINISH_BITS] == '0);
    if (cmd_waiting_r) assume (i_cmd == cmd_held_r);
    if (i_cmd.valid) begin
      assume (keys_open);
      assume (!cmd_pending_r);
      assume (i_cmd.op != 2'd3);
      assume (i_cmd.rule_id < RULES);
    end
    assume (!i_inj_arm.armed);
  end
`endif

  // metered keys at the result stage, to show what the proof reaches
  meter_req_t req_line_r[LANES][REQ_DELAY];
  meter_class_t class_line_r[LANES][CLASS_DELAY];
  logic [LANES-1:0] done_metered;
  logic [ROW_BITS-1:0] done_row[LANES];
  logic [LANES-1:0] done_metered_r[DISTANCES];
  logic [ROW_BITS-1:0] done_row_r[DISTANCES][LANES];
  logic [RATE_CLASS_W-1:0] done_class_r[DISTANCES][LANES];
  color_e done_color_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int stage = 0; stage < REQ_DELAY; stage++) req_line_r[lane][stage] <= '0;
        for (int stage = 0; stage < CLASS_DELAY; stage++) class_line_r[lane][stage] <= '0;
      end
      for (int distance = 0; distance < DISTANCES; distance++) done_metered_r[distance] <= '0;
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
      done_metered_r[0] <= done_metered;
      for (int distance = 1; distance < DISTANCES; distance++) begin
        done_metered_r[distance] <= done_metered_r[distance-1];
      end
    end
    done_row_r[0] <= done_row;
    done_color_r  <= rsp[0].color;
    for (int lane = 0; lane < LANES; lane++) begin
      done_class_r[0][lane] <= class_line_r[lane][CLASS_DELAY-1].rate_class;
    end
    for (int distance = 1; distance < DISTANCES; distance++) begin
      done_row_r[distance]   <= done_row_r[distance-1];
      done_class_r[distance] <= done_class_r[distance-1];
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      done_metered[lane] = class_line_r[lane][CLASS_DELAY-1].metered;
      done_row[lane] = ROW_BITS'(req_line_r[lane][REQ_DELAY-1].rule_id);
    end
  end

  // a lane-0 key after a lane-0 key of another class on the same row, at each
  // distance up to the window and one beyond it, green because it found the
  // other class
  logic [DISTANCES-1:0] after_update;

  always_comb begin
    for (int distance = 0; distance < DISTANCES; distance++) begin
      after_update[distance] = i_rst_n && done_metered[0] && done_metered_r[distance][0] &&
          done_row[0] == done_row_r[distance][0] &&
          class_line_r[0][CLASS_DELAY-1].rate_class != done_class_r[distance][0] &&
          rsp[0].color == COLOR_GREEN;
    end
  end

  for (genvar distance = 0; distance < DISTANCES; distance++) begin : g_distance
    c_after_update :
    cover property (@(posedge i_clk) after_update[distance]);
  end

  // a read that finds the class written by a key one cycle before it
  c_read_after_key :
  cover property (@(posedge i_clk) i_rst_n && cmd_rsp.done && cmd_taken_r.op == METER_OP_READ &&
      done_metered_r[0][0] && done_row_r[0][0] == ROW_BITS'(cmd_taken_r.rule_id) &&
      cmd_rsp.row.rate_class != '0);

  // under the applied profiles, a key that finds the debt that a green key of its
  // class left on its row in the cycle before
  if (APPLY) begin : g_apply
    c_forwarded_debt :
    cover property (@(posedge i_clk) i_rst_n && done_metered[0] && done_metered_r[0][0] &&
        done_row[0] == done_row_r[0][0] &&
        class_line_r[0][CLASS_DELAY-1].rate_class == done_class_r[0][0] &&
        done_color_r == COLOR_GREEN && rsp[0].color == COLOR_YELLOW);
  end

  // both lanes on one row in one beat, lane 1 after a lane 0 that did not change the
  // row's committed finish
  if (LANES > 1) begin : g_pair
    c_same_beat :
    cover property (@(posedge i_clk) i_rst_n && &done_metered && done_row[0] == done_row[1] &&
        rsp[0].color == COLOR_YELLOW && rsp[1].color == COLOR_GREEN);
  end

endmodule
