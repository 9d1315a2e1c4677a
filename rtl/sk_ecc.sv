module sk_ecc
  import sk_pkg::*;
#(
    parameter  int TREES     = 4,
    parameter  int LEAF_SIZE = 8,
    parameter  int RULES     = 32768,
    parameter  int LANES     = 1,
    localparam int MEMS      = MNT_MEMS,
    localparam int BANKS     = meter_banks(LANES),
    localparam int LOST_W    = $clog2(ecc_reports(LANES) + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // key read reports of every lane
    input ecc_report_t i_report       [LANES][MAX_TREES][TREE_MEMS],
    input ecc_report_t i_action_report[LANES],

    // meter bank reports
    input meter_report_t i_meter_report[BANKS],

    // maintenance network
    input  mnt_joined_t i_mnt_status     [MEMS],
    output scrub_cmd_t  o_scrub_cmd,
    input  logic        i_scrub_ready,
    output inj_arm_t    o_inj_arm,
    input  logic        i_inj_taken,
    input  logic        i_meter_inj_taken,

    // scrubber control
    input  logic        i_scrub_enable,
    input  logic [15:0] i_scrub_interval,
    output logic [31:0] o_scrub_passes,

    // injection control
    input  logic                 i_inject,
    input  logic                 i_inject_arm,
    input  logic [ MEM_ID_W-1:0] i_inject_mem_id,
    input  logic [   LANE_W-1:0] i_inject_lane,
    input  logic                 i_inject_two,
    input  logic [INJ_POS_W-1:0] i_inject_pos0,
    input  logic [INJ_POS_W-1:0] i_inject_pos1,
    output logic                 o_inject_armed,

    // corrected errors
    output logic                o_corrected,
    output logic                o_corr_last_valid,
    output logic [MEM_ID_W-1:0] o_corr_last_mem_id,
    output logic [   ROW_W-1:0] o_corr_last_row,
    output logic [  LANE_W-1:0] o_corr_last_lane,

    // uncorrectable error log
    input  logic                i_ue_pop,
    output logic                o_ue_head_valid,
    output logic                o_ue_head_scrub,
    output logic [MEM_ID_W-1:0] o_ue_head_mem_id,
    output logic [   ROW_W-1:0] o_ue_head_row,
    output logic [  LANE_W-1:0] o_ue_head_lane,
    output logic [         3:0] o_ue_count,
    output logic [        15:0] o_ue_lost,
    output logic                o_uncorrectable,
    output logic                o_log_overflow,
    output logic                o_lost_report,
    output logic [  LOST_W-1:0] o_lost_count
);

  // one index per memory, equal to its memory ID
  localparam int ACTION_INDEX = int'(MEM_ID_ACTION);

  ecc_report_t key_report[LANES][MEMS];
  ecc_report_t scrub_report[MEMS];
  logic [LANE_W-1:0] scrub_lane[MEMS];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar pipeline = 0; pipeline < MAX_TREES; pipeline++) begin : g_pipeline
      for (genvar memory = 0; memory < TREE_MEMS; memory++) begin : g_memory
        assign key_report[lane][pipeline*TREE_MEMS+memory] = i_report[lane][pipeline][memory];
      end
    end

    assign key_report[lane][ACTION_INDEX] = i_action_report[lane];
  end

  // scrub rounds, repairs and scrub credits
  logic repair_valid;
  logic [MEM_ID_W-1:0] repair_mem_id;
  logic [ROW_W-1:0] repair_row;

  sk_scrub #(
      .TREES    (TREES),
      .LEAF_SIZE(LEAF_SIZE),
      .RULES    (RULES),
      .LANES    (LANES)
  ) u_scrub (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enable       (i_scrub_enable),
      .i_interval     (i_scrub_interval),
      .o_passes       (o_scrub_passes),
      .i_mnt_status   (i_mnt_status),
      .o_scrub_cmd    (o_scrub_cmd),
      .i_scrub_ready  (i_scrub_ready),
      .o_report       (scrub_report),
      .o_report_lane  (scrub_lane),
      .i_repair_valid (repair_valid),
      .i_repair_mem_id(repair_mem_id),
      .i_repair_row   (repair_row)
  );

  // report arbitration, corrected errors and the log
  sk_ecc_log #(
      .TREES    (TREES),
      .LEAF_SIZE(LEAF_SIZE),
      .LANES    (LANES)
  ) u_log (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_key_report      (key_report),
      .i_scrub_report    (scrub_report),
      .i_scrub_lane      (scrub_lane),
      .i_meter_report    (i_meter_report),
      .o_repair_valid    (repair_valid),
      .o_repair_mem_id   (repair_mem_id),
      .o_repair_row      (repair_row),
      .o_corrected       (o_corrected),
      .o_corr_last_valid (o_corr_last_valid),
      .o_corr_last_mem_id(o_corr_last_mem_id),
      .o_corr_last_row   (o_corr_last_row),
      .o_corr_last_lane  (o_corr_last_lane),
      .i_ue_pop          (i_ue_pop),
      .o_ue_head_valid   (o_ue_head_valid),
      .o_ue_head_scrub   (o_ue_head_scrub),
      .o_ue_head_mem_id  (o_ue_head_mem_id),
      .o_ue_head_row     (o_ue_head_row),
      .o_ue_head_lane    (o_ue_head_lane),
      .o_ue_count        (o_ue_count),
      .o_ue_lost         (o_ue_lost),
      .o_uncorrectable   (o_uncorrectable),
      .o_log_overflow    (o_log_overflow),
      .o_lost_report     (o_lost_report),
      .o_lost_count      (o_lost_count)
  );

  // injection, armed until an image row or a meter command takes it
  inj_arm_t inj_arm_r;

  // a new command wins over a row that takes the old one in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inj_arm_r <= '0;
    end else if (i_inject) begin
      inj_arm_r.armed <= i_inject_arm;
      inj_arm_r.mem_id <= i_inject_mem_id;
      inj_arm_r.two <= i_inject_two;
      inj_arm_r.pos0 <= i_inject_pos0;
      inj_arm_r.pos1 <= i_inject_pos1;
      inj_arm_r.lane <= (LANES > 1) ? i_inject_lane : '0;
    end else if (i_inj_taken || i_meter_inj_taken) begin
      inj_arm_r.armed <= 1'b0;
    end
  end

  assign o_inj_arm = inj_arm_r;
  assign o_inject_armed = inj_arm_r.armed;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  a_taken_when_armed :
  assert property (disable iff (!i_rst_n) i_inj_taken |-> inj_arm_r.armed && mnt_mem_exists(
      int'(inj_arm_r.mem_id), TREES, LEAF_SIZE
  ));

  a_meter_taken_when_armed :
  assert property (disable iff (!i_rst_n) i_meter_inj_taken |-> inj_arm_r.armed && meter_bank_exists(
      int'(inj_arm_r.mem_id), LANES
  ));

  a_one_taker :
  assert property (disable iff (!i_rst_n) !(i_inj_taken && i_meter_inj_taken));

  a_disarm_on_taken :
  assert property (disable iff (!i_rst_n)
      i_rst_n && (i_inj_taken || i_meter_inj_taken) && !i_inject |=> !inj_arm_r.armed);

  a_new_command_wins :
  assert property (disable iff (!i_rst_n) i_rst_n && i_inject |=> inj_arm_r.armed == $past(
      i_inject_arm
  ));

  a_arm_only_by_command :
  assert property (disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$past(
      i_inject
  ) |-> !$rose(
      inj_arm_r.armed
  ));

  a_inject_lane :
  assert property (disable iff (!i_rst_n) 32'(inj_arm_r.lane) < LANES);

  a_uncorrectable_flagged :
  assert property (disable iff (!i_rst_n) o_log_overflow |-> o_uncorrectable);
`endif

endmodule
