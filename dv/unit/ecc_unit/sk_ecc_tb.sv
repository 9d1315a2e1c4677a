module sk_ecc_tb
  import sk_pkg::*;
#(
    parameter  int TREES     = 4,
    parameter  int LEAF_SIZE = 8,
    parameter  int RULES     = 1024,
    localparam int MEMS      = MAX_TREES * TREE_MEMS + 1,
    localparam int DATA_W    = MAX_ROW_DATA_W,
    localparam int LOST_W    = $clog2(2 * MEMS + 1)
) (
    input logic clk,
    input logic rst_n,

    // memory side, one lane per memory ID
    input logic [             MEMS-1:0] mem_ready,
    input logic [             MEMS-1:0] img_busy,
    input logic [       MEMS*ROW_W-1:0] img_row,
    input logic [             MEMS-1:0] ret_valid,
    input logic [MEMS*ACTION_WORDS-1:0] ret_corrected,
    input logic [MEMS*ACTION_WORDS-1:0] ret_uncorrectable,
    input logic [      MEMS*DATA_W-1:0] ret_data,
    input logic [             MEMS-1:0] key_valid,
    input logic [             MEMS-1:0] key_uncorrectable,
    input logic [       MEMS*ROW_W-1:0] key_row,

    // scrub requests and injection as each memory sees them
    output logic [       MEMS-1:0] scrub_valid,
    output logic [       MEMS-1:0] scrub_write,
    output logic [ MEMS*ROW_W-1:0] scrub_row,
    output logic [MEMS*DATA_W-1:0] scrub_data,
    output logic [       MEMS-1:0] inj_valid,
    output logic                   inj_two,
    output logic [  INJ_POS_W-1:0] inj_pos0,
    output logic [  INJ_POS_W-1:0] inj_pos1,

    // control
    input  logic                 scrub_enable,
    input  logic [         15:0] scrub_interval,
    output logic [         31:0] scrub_passes,
    input  logic                 inject,
    input  logic                 inject_arm,
    input  logic [ MEM_ID_W-1:0] inject_mem_id,
    input  logic                 inject_two,
    input  logic [INJ_POS_W-1:0] inject_pos0,
    input  logic [INJ_POS_W-1:0] inject_pos1,
    output logic                 inject_armed,
    output logic                 corrected,
    output logic                 corr_last_valid,
    output logic [ MEM_ID_W-1:0] corr_last_mem_id,
    output logic [    ROW_W-1:0] corr_last_row,
    input  logic                 ue_pop,
    output logic                 ue_head_valid,
    output logic                 ue_head_scrub,
    output logic [ MEM_ID_W-1:0] ue_head_mem_id,
    output logic [    ROW_W-1:0] ue_head_row,
    output logic [          3:0] ue_count,
    output logic [         15:0] ue_lost,
    output logic                 uncorrectable,
    output logic                 log_overflow,
    output logic                 lost_report,
    output logic [   LOST_W-1:0] lost_count
);

  localparam int ACTION_INDEX = int'(MEM_ID_ACTION);

  ecc_report_t report[MAX_TREES][TREE_MEMS];
  ecc_report_t action_report;
  mnt_req_t mem_req[MAX_TREES][TREE_MEMS];
  mnt_rsp_t mem_rsp[MAX_TREES][TREE_MEMS];
  mnt_req_t action_mem_req;
  mnt_rsp_t action_mem_rsp;
  mnt_req_t scrub_req[MAX_TREES][TREE_MEMS];
  mnt_rsp_t scrub_rsp[MAX_TREES][TREE_MEMS];
  mnt_req_t scrub_action_req;
  mnt_rsp_t scrub_action_rsp;
  inj_t inj[MAX_TREES][TREE_MEMS];
  logic inj_taken[MAX_TREES][TREE_MEMS];
  inj_t action_inj;
  logic action_inj_taken;

  ecc_report_t lane_report[MEMS];
  mnt_req_t lane_mem_req[MEMS];
  mnt_rsp_t lane_mem_rsp[MEMS];
  mnt_req_t lane_scrub_req[MEMS];
  mnt_rsp_t lane_scrub_rsp[MEMS];
  inj_t lane_inj[MEMS];
  logic [MEMS-1:0] lane_taken;

  // an image row takes the memory ahead of the scrubber, as the update unit does
  for (genvar lane = 0; lane < MEMS; lane++) begin : g_lane
    always_comb begin
      lane_report[lane] = '0;
      lane_report[lane].valid = key_valid[lane];
      lane_report[lane].uncorrectable = key_uncorrectable[lane];
      lane_report[lane].mem_id = MEM_ID_W'(lane);
      lane_report[lane].row = key_row[lane*ROW_W+:ROW_W];
    end

    always_comb begin
      if (img_busy[lane]) begin
        lane_mem_req[lane] = '0;
        lane_mem_req[lane].valid = 1'b1;
        lane_mem_req[lane].write = 1'b1;
        lane_mem_req[lane].row = img_row[lane*ROW_W+:ROW_W];
      end else begin
        lane_mem_req[lane] = lane_scrub_req[lane];
      end
    end

    assign lane_taken[lane] = lane_inj[lane].valid && lane_mem_req[lane].valid &&
        lane_mem_req[lane].write && mem_ready[lane];
    assign scrub_valid[lane] = lane_scrub_req[lane].valid;
    assign scrub_write[lane] = lane_scrub_req[lane].write;
    assign scrub_row[lane*ROW_W+:ROW_W] = lane_scrub_req[lane].row;
    assign scrub_data[lane*DATA_W+:DATA_W] = lane_scrub_req[lane].data;
    assign inj_valid[lane] = lane_inj[lane].valid;
  end

  for (genvar lane = 0; lane < MEMS; lane++) begin : g_rsp
    always_comb begin
      lane_mem_rsp[lane] = '0;
      lane_mem_rsp[lane].ready = mem_ready[lane];
      lane_mem_rsp[lane].rvalid = ret_valid[lane];
      lane_mem_rsp[lane].rcorrected = ret_corrected[lane*ACTION_WORDS+:ACTION_WORDS];
      lane_mem_rsp[lane].runcorrectable = ret_uncorrectable[lane*ACTION_WORDS+:ACTION_WORDS];
      lane_mem_rsp[lane].rdata = ret_data[lane*DATA_W+:DATA_W];
      lane_scrub_rsp[lane] = lane_mem_rsp[lane];
      lane_scrub_rsp[lane].ready = mem_ready[lane] && !img_busy[lane];
    end
  end

  for (genvar pipeline = 0; pipeline < MAX_TREES; pipeline++) begin : g_pipeline
    for (genvar memory = 0; memory < TREE_MEMS; memory++) begin : g_memory
      localparam int LANE = pipeline * TREE_MEMS + memory;

      assign report[pipeline][memory] = lane_report[LANE];
      assign mem_req[pipeline][memory] = lane_mem_req[LANE];
      assign mem_rsp[pipeline][memory] = lane_mem_rsp[LANE];
      assign scrub_rsp[pipeline][memory] = lane_scrub_rsp[LANE];
      assign lane_scrub_req[LANE] = scrub_req[pipeline][memory];
      assign lane_inj[LANE] = inj[pipeline][memory];
      assign inj_taken[pipeline][memory] = lane_taken[LANE];
    end
  end

  assign action_report = lane_report[ACTION_INDEX];
  assign action_mem_req = lane_mem_req[ACTION_INDEX];
  assign action_mem_rsp = lane_mem_rsp[ACTION_INDEX];
  assign scrub_action_rsp = lane_scrub_rsp[ACTION_INDEX];
  assign lane_scrub_req[ACTION_INDEX] = scrub_action_req;
  assign lane_inj[ACTION_INDEX] = action_inj;
  assign action_inj_taken = lane_taken[ACTION_INDEX];

  assign inj_two = action_inj.two;
  assign inj_pos0 = action_inj.pos0;
  assign inj_pos1 = action_inj.pos1;

  sk_ecc #(
      .TREES    (TREES),
      .LEAF_SIZE(LEAF_SIZE),
      .RULES    (RULES)
  ) u_ecc (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_report          (report),
      .i_action_report   (action_report),
      .i_mem_req         (mem_req),
      .i_mem_rsp         (mem_rsp),
      .i_action_mem_req  (action_mem_req),
      .i_action_mem_rsp  (action_mem_rsp),
      .o_scrub_req       (scrub_req),
      .i_scrub_rsp       (scrub_rsp),
      .o_scrub_action_req(scrub_action_req),
      .i_scrub_action_rsp(scrub_action_rsp),
      .o_inj             (inj),
      .i_inj_taken       (inj_taken),
      .o_action_inj      (action_inj),
      .i_action_inj_taken(action_inj_taken),
      .i_scrub_enable    (scrub_enable),
      .i_scrub_interval  (scrub_interval),
      .o_scrub_passes    (scrub_passes),
      .i_inject          (inject),
      .i_inject_arm      (inject_arm),
      .i_inject_mem_id   (inject_mem_id),
      .i_inject_two      (inject_two),
      .i_inject_pos0     (inject_pos0),
      .i_inject_pos1     (inject_pos1),
      .o_inject_armed    (inject_armed),
      .o_corrected       (corrected),
      .o_corr_last_valid (corr_last_valid),
      .o_corr_last_mem_id(corr_last_mem_id),
      .o_corr_last_row   (corr_last_row),
      .i_ue_pop          (ue_pop),
      .o_ue_head_valid   (ue_head_valid),
      .o_ue_head_scrub   (ue_head_scrub),
      .o_ue_head_mem_id  (ue_head_mem_id),
      .o_ue_head_row     (ue_head_row),
      .o_ue_count        (ue_count),
      .o_ue_lost         (ue_lost),
      .o_uncorrectable   (uncorrectable),
      .o_log_overflow    (log_overflow),
      .o_lost_report     (lost_report),
      .o_lost_count      (lost_count)
  );

endmodule
