module sk_meter_tb
  import sk_pkg::*;
#(
    parameter  int RULES = 1024,
    parameter  int LANES = 1,
    localparam int BANKS = LANES * LANES
) (
    input  logic clk,
    input  logic rst_n,
    output logic init_done,

    // lane l on bits of the packed ports from l times the field width
    input  logic [          LANES-1:0] req_valid,
    input  logic [LANES*RULE_ID_W-1:0] req_rule_id,
    input  logic [  LANES*FRAME_W-1:0] req_length,
    input  logic [          LANES-1:0] class_metered,
    input  logic [LANES*RATE_CLASS_W-1:0] class_rate,
    output logic [        LANES*2-1:0] rsp_color,
    output logic [          LANES-1:0] rsp_drop,
    output logic [          LANES-1:0] rsp_uncorrectable,

    // profile k on bits of the packed ports from k times the field width
    input  logic [ METER_PROFILES*METER_RATE_W-1:0] peak_rate,
    input  logic [ METER_PROFILES*METER_RATE_W-1:0] commit_rate,
    input  logic [METER_PROFILES*METER_BURST_W-1:0] peak_burst,
    input  logic [METER_PROFILES*METER_BURST_W-1:0] commit_burst,
    input  logic [               METER_PROFILES-1:0] red_drop,
    input  logic                                     apply,
    output logic                                     apply_ready,
    output logic [      METER_PROFILES*METER_W-1:0] peak_clock,
    output logic [      METER_PROFILES*METER_W-1:0] commit_clock,

    input  logic                    cmd_valid,
    input  logic [             1:0] cmd_op,
    input  logic [   RULE_ID_W-1:0] cmd_rule_id,
    input  logic [RATE_CLASS_W-1:0] cmd_class,
    input  logic [     METER_W-1:0] cmd_peak,
    input  logic [     METER_W-1:0] cmd_commit,
    output logic                    cmd_ready,
    output logic                    cmd_done,
    output logic                    cmd_uncorrectable,
    output logic [RATE_CLASS_W-1:0] cmd_rsp_class,
    output logic [     METER_W-1:0] cmd_rsp_peak,
    output logic [     METER_W-1:0] cmd_rsp_commit,
    input  logic                    sweep_enable,
    output logic [            31:0] sweep_passes,

    input  logic                 inj_armed,
    input  logic [ MEM_ID_W-1:0] inj_mem_id,
    input  logic                 inj_two,
    input  logic [INJ_POS_W-1:0] inj_pos0,
    input  logic [INJ_POS_W-1:0] inj_pos1,
    input  logic [   LANE_W-1:0] inj_lane,
    output logic                 inj_taken,

    // bank b on bits of the packed ports from b times the field width
    output logic [              BANKS-1:0] report_valid,
    output logic [              BANKS-1:0] report_uncorrectable,
    output logic [              BANKS-1:0] report_sweep,
    output logic [ BANKS*METER_BANK_W-1:0] report_bank,
    output logic [   BANKS*RULE_ID_W-1:0] report_row
);

  meter_req_t req[LANES];
  meter_class_t rate_class[LANES];
  meter_rsp_t rsp[LANES];
  meter_profile_t profiles[METER_PROFILES];
  logic [METER_W-1:0] peak_clocks[METER_PROFILES];
  logic [METER_W-1:0] commit_clocks[METER_PROFILES];
  meter_cmd_t cmd;
  meter_cmd_rsp_t cmd_rsp;
  inj_arm_t inj_arm;
  meter_report_t report[BANKS];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    always_comb begin
      req[lane].valid = req_valid[lane];
      req[lane].rule_id = req_rule_id[lane*RULE_ID_W+:RULE_ID_W];
      req[lane].frame_length = req_length[lane*FRAME_W+:FRAME_W];
      rate_class[lane].metered = class_metered[lane];
      rate_class[lane].rate_class = class_rate[lane*RATE_CLASS_W+:RATE_CLASS_W];
    end

    assign rsp_color[lane*2+:2] = rsp[lane].color;
    assign rsp_drop[lane] = rsp[lane].drop;
    assign rsp_uncorrectable[lane] = rsp[lane].uncorrectable;
  end

  for (genvar k = 0; k < METER_PROFILES; k++) begin : g_profile
    always_comb begin
      profiles[k].peak_rate = peak_rate[k*METER_RATE_W+:METER_RATE_W];
      profiles[k].commit_rate = commit_rate[k*METER_RATE_W+:METER_RATE_W];
      profiles[k].peak_burst = peak_burst[k*METER_BURST_W+:METER_BURST_W];
      profiles[k].commit_burst = commit_burst[k*METER_BURST_W+:METER_BURST_W];
      profiles[k].red_drop = red_drop[k];
    end

    assign peak_clock[k*METER_W+:METER_W] = peak_clocks[k];
    assign commit_clock[k*METER_W+:METER_W] = commit_clocks[k];
  end

  always_comb begin
    cmd.valid = cmd_valid;
    cmd.op = meter_op_e'(cmd_op);
    cmd.rule_id = cmd_rule_id;
    cmd.row.rate_class = cmd_class;
    cmd.row.peak_finish = cmd_peak;
    cmd.row.commit_finish = cmd_commit;
    inj_arm.armed = inj_armed;
    inj_arm.mem_id = inj_mem_id;
    inj_arm.two = inj_two;
    inj_arm.pos0 = inj_pos0;
    inj_arm.pos1 = inj_pos1;
    inj_arm.lane = inj_lane;
  end

  assign cmd_done = cmd_rsp.done;
  assign cmd_uncorrectable = cmd_rsp.uncorrectable;
  assign cmd_rsp_class = cmd_rsp.row.rate_class;
  assign cmd_rsp_peak = cmd_rsp.row.peak_finish;
  assign cmd_rsp_commit = cmd_rsp.row.commit_finish;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign report_valid[bank] = report[bank].valid;
    assign report_uncorrectable[bank] = report[bank].uncorrectable;
    assign report_sweep[bank] = report[bank].sweep;
    assign report_bank[bank*METER_BANK_W+:METER_BANK_W] = report[bank].bank;
    assign report_row[bank*RULE_ID_W+:RULE_ID_W] = report[bank].row;
  end

  sk_meter #(
      .RULES(RULES),
      .LANES(LANES)
  ) u_meter (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .o_init_done   (init_done),
      .i_req         (req),
      .i_class       (rate_class),
      .o_rsp         (rsp),
      .i_profiles    (profiles),
      .i_apply       (apply),
      .o_apply_ready (apply_ready),
      .o_peak_clock  (peak_clocks),
      .o_commit_clock(commit_clocks),
      .i_cmd         (cmd),
      .o_cmd_ready   (cmd_ready),
      .o_cmd_rsp     (cmd_rsp),
      .i_sweep_enable(sweep_enable),
      .o_sweep_passes(sweep_passes),
      .i_inj_arm     (inj_arm),
      .o_inj_taken   (inj_taken),
      .o_report      (report)
  );

endmodule
