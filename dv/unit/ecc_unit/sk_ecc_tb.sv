module sk_ecc_tb
  import sk_pkg::*;
#(
    parameter  int TREES     = 4,
    parameter  int LEAF_SIZE = 8,
    parameter  int RULES     = 1024,
    parameter  int LANES     = 1,
    localparam int MEMS      = MNT_MEMS,
    localparam int REPORTS   = LANES * MEMS,
    localparam int BANKS     = LANES * LANES,
    localparam int LOST_W    = $clog2(ecc_reports(LANES) + 1)
) (
    input logic clk,
    input logic rst_n,

    // key reads of lane l and memory m at bit l * MEMS + m, and the joined status return,
    // whose outcome bits are laid out the same way
    input logic [      REPORTS-1:0] key_valid,
    input logic [      REPORTS-1:0] key_uncorrectable,
    input logic [REPORTS*ROW_W-1:0] key_row,
    input logic [         MEMS-1:0] status_landed,
    input logic [      REPORTS-1:0] status_corrected,
    input logic [      REPORTS-1:0] status_uncorrectable,
    input logic [         MEMS-1:0] status_freed,

    // meter bank b's report at bit b
    input logic [          BANKS-1:0] meter_valid,
    input logic [          BANKS-1:0] meter_uncorrectable,
    input logic [          BANKS-1:0] meter_sweep,
    input logic [BANKS*RULE_ID_W-1:0] meter_row,

    // head side
    output logic                 scrub_valid,
    output logic [ MEM_ID_W-1:0] scrub_mem_id,
    output logic [    ROW_W-1:0] scrub_row,
    input  logic                 scrub_ready,
    output logic                 inj_armed,
    output logic [ MEM_ID_W-1:0] inj_mem_id,
    output logic                 inj_two,
    output logic [INJ_POS_W-1:0] inj_pos0,
    output logic [INJ_POS_W-1:0] inj_pos1,
    output logic [   LANE_W-1:0] inj_lane,
    input  logic                 inj_taken,
    input  logic                 meter_inj_taken,

    // control
    input  logic                 scrub_enable,
    input  logic [         15:0] scrub_interval,
    output logic [         31:0] scrub_passes,
    input  logic                 inject,
    input  logic                 inject_arm,
    input  logic [ MEM_ID_W-1:0] inject_mem_id,
    input  logic [   LANE_W-1:0] inject_lane,
    input  logic                 inject_two,
    input  logic [INJ_POS_W-1:0] inject_pos0,
    input  logic [INJ_POS_W-1:0] inject_pos1,
    output logic                 inject_armed,
    output logic                 corrected,
    output logic                 corr_last_valid,
    output logic [ MEM_ID_W-1:0] corr_last_mem_id,
    output logic [    ROW_W-1:0] corr_last_row,
    output logic [   LANE_W-1:0] corr_last_lane,
    input  logic                 ue_pop,
    output logic                 ue_head_valid,
    output logic                 ue_head_scrub,
    output logic [ MEM_ID_W-1:0] ue_head_mem_id,
    output logic [    ROW_W-1:0] ue_head_row,
    output logic [   LANE_W-1:0] ue_head_lane,
    output logic [          3:0] ue_count,
    output logic [         15:0] ue_lost,
    output logic                 uncorrectable,
    output logic                 log_overflow,
    output logic                 lost_report,
    output logic [   LOST_W-1:0] lost_count
);

  ecc_report_t report[LANES][MAX_TREES][TREE_MEMS];
  ecc_report_t action_report[LANES];
  ecc_report_t lane_report[LANES][MEMS];
  mnt_joined_t status[MEMS];
  scrub_cmd_t scrub_cmd;
  inj_arm_t inj_arm;
  meter_report_t meter_report[BANKS];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    always_comb begin
      meter_report[bank] = '0;
      meter_report[bank].valid = meter_valid[bank];
      meter_report[bank].uncorrectable = meter_uncorrectable[bank];
      meter_report[bank].sweep = meter_sweep[bank];
      meter_report[bank].bank = METER_BANK_W'(bank);
      meter_report[bank].row = meter_row[bank*RULE_ID_W+:RULE_ID_W];
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    for (genvar mem = 0; mem < MEMS; mem++) begin : g_mem
      localparam int BIT = lane * MEMS + mem;

      always_comb begin
        lane_report[lane][mem] = '0;
        lane_report[lane][mem].valid = key_valid[BIT];
        lane_report[lane][mem].uncorrectable = key_uncorrectable[BIT];
        lane_report[lane][mem].mem_id = MEM_ID_W'(mem);
        lane_report[lane][mem].row = key_row[BIT*ROW_W+:ROW_W];
      end
    end

    for (genvar pipeline = 0; pipeline < MAX_TREES; pipeline++) begin : g_pipeline
      for (genvar memory = 0; memory < TREE_MEMS; memory++) begin : g_memory
        assign report[lane][pipeline][memory] = lane_report[lane][pipeline*TREE_MEMS+memory];
      end
    end

    assign action_report[lane] = lane_report[lane][int'(MEM_ID_ACTION)];
  end

  for (genvar mem = 0; mem < MEMS; mem++) begin : g_status
    always_comb begin
      status[mem] = '0;
      status[mem].landed = status_landed[mem];
      status[mem].scrub_freed = status_freed[mem];
      for (int lane = 0; lane < LANES; lane++) begin
        status[mem].scrub_corrected[lane] = status_corrected[lane*MEMS+mem];
        status[mem].scrub_uncorrectable[lane] = status_uncorrectable[lane*MEMS+mem];
      end
    end
  end

  assign scrub_valid = scrub_cmd.valid;
  assign scrub_mem_id = scrub_cmd.mem_id;
  assign scrub_row = scrub_cmd.row;
  assign inj_armed = inj_arm.armed;
  assign inj_mem_id = inj_arm.mem_id;
  assign inj_two = inj_arm.two;
  assign inj_pos0 = inj_arm.pos0;
  assign inj_pos1 = inj_arm.pos1;
  assign inj_lane = inj_arm.lane;

  sk_ecc #(
      .TREES    (TREES),
      .LEAF_SIZE(LEAF_SIZE),
      .RULES    (RULES),
      .LANES    (LANES)
  ) u_ecc (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_report          (report),
      .i_action_report   (action_report),
      .i_meter_report    (meter_report),
      .i_mnt_status      (status),
      .o_scrub_cmd       (scrub_cmd),
      .i_scrub_ready     (scrub_ready),
      .o_inj_arm         (inj_arm),
      .i_inj_taken       (inj_taken),
      .i_meter_inj_taken (meter_inj_taken),
      .i_scrub_enable    (scrub_enable),
      .i_scrub_interval  (scrub_interval),
      .o_scrub_passes    (scrub_passes),
      .i_inject          (inject),
      .i_inject_arm      (inject_arm),
      .i_inject_mem_id   (inject_mem_id),
      .i_inject_lane     (inject_lane),
      .i_inject_two      (inject_two),
      .i_inject_pos0     (inject_pos0),
      .i_inject_pos1     (inject_pos1),
      .o_inject_armed    (inject_armed),
      .o_corrected       (corrected),
      .o_corr_last_valid (corr_last_valid),
      .o_corr_last_mem_id(corr_last_mem_id),
      .o_corr_last_row   (corr_last_row),
      .o_corr_last_lane  (corr_last_lane),
      .i_ue_pop          (ue_pop),
      .o_ue_head_valid   (ue_head_valid),
      .o_ue_head_scrub   (ue_head_scrub),
      .o_ue_head_mem_id  (ue_head_mem_id),
      .o_ue_head_row     (ue_head_row),
      .o_ue_head_lane    (ue_head_lane),
      .o_ue_count        (ue_count),
      .o_ue_lost         (ue_lost),
      .o_uncorrectable   (uncorrectable),
      .o_log_overflow    (log_overflow),
      .o_lost_report     (lost_report),
      .o_lost_count      (lost_count)
  );

endmodule
