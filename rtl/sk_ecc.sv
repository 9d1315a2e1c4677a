module sk_ecc
  import sk_pkg::*;
#(
    parameter  int TREES     = 4,
    parameter  int LEAF_SIZE = 8,
    parameter  int RULES     = 32768,
    localparam int MEMS      = MAX_TREES * TREE_MEMS + 1,
    localparam int LOST_W    = $clog2(2 * MEMS + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // key read reports
    input ecc_report_t i_report       [MAX_TREES][TREE_MEMS],
    input ecc_report_t i_action_report,

    // maintenance ports as the memories see them
    input mnt_req_t i_mem_req       [MAX_TREES][TREE_MEMS],
    input mnt_rsp_t i_mem_rsp       [MAX_TREES][TREE_MEMS],
    input mnt_req_t i_action_mem_req,
    input mnt_rsp_t i_action_mem_rsp,

    // scrub and repair requests
    output mnt_req_t o_scrub_req       [MAX_TREES][TREE_MEMS],
    input  mnt_rsp_t i_scrub_rsp       [MAX_TREES][TREE_MEMS],
    output mnt_req_t o_scrub_action_req,
    input  mnt_rsp_t i_scrub_action_rsp,

    // error injection
    output inj_t o_inj             [MAX_TREES][TREE_MEMS],
    input  logic i_inj_taken       [MAX_TREES][TREE_MEMS],
    output inj_t o_action_inj,
    input  logic i_action_inj_taken,

    // scrubber control
    input  logic        i_scrub_enable,
    input  logic [15:0] i_scrub_interval,
    output logic [31:0] o_scrub_passes,

    // injection control
    input  logic                 i_inject,
    input  logic                 i_inject_arm,
    input  logic [ MEM_ID_W-1:0] i_inject_mem_id,
    input  logic                 i_inject_two,
    input  logic [INJ_POS_W-1:0] i_inject_pos0,
    input  logic [INJ_POS_W-1:0] i_inject_pos1,
    output logic                 o_inject_armed,

    // corrected errors
    output logic                o_corrected,
    output logic                o_corr_last_valid,
    output logic [MEM_ID_W-1:0] o_corr_last_mem_id,
    output logic [   ROW_W-1:0] o_corr_last_row,

    // uncorrectable error log
    input  logic                i_ue_pop,
    output logic                o_ue_head_valid,
    output logic                o_ue_head_scrub,
    output logic [MEM_ID_W-1:0] o_ue_head_mem_id,
    output logic [   ROW_W-1:0] o_ue_head_row,
    output logic [         3:0] o_ue_count,
    output logic [        15:0] o_ue_lost,
    output logic                o_uncorrectable,
    output logic                o_log_overflow,
    output logic                o_lost_report,
    output logic [  LOST_W-1:0] o_lost_count
);

  // one index per memory, equal to its memory ID
  localparam int ACTION_INDEX = int'(MEM_ID_ACTION);

  ecc_report_t key_report[MEMS];
  ecc_report_t scrub_report[MEMS];
  mnt_req_t mem_req[MEMS];
  mnt_rsp_t mem_rsp[MEMS];
  mnt_req_t scrub_req[MEMS];
  mnt_rsp_t scrub_rsp[MEMS];

  for (genvar pipeline = 0; pipeline < MAX_TREES; pipeline++) begin : g_pipeline
    for (genvar memory = 0; memory < TREE_MEMS; memory++) begin : g_memory
      localparam int INDEX = pipeline * TREE_MEMS + memory;

      assign key_report[INDEX] = i_report[pipeline][memory];
      assign mem_req[INDEX] = i_mem_req[pipeline][memory];
      assign mem_rsp[INDEX] = i_mem_rsp[pipeline][memory];
      assign scrub_rsp[INDEX] = i_scrub_rsp[pipeline][memory];
      assign o_scrub_req[pipeline][memory] = scrub_req[INDEX];
    end
  end

  assign key_report[ACTION_INDEX] = i_action_report;
  assign mem_req[ACTION_INDEX] = i_action_mem_req;
  assign mem_rsp[ACTION_INDEX] = i_action_mem_rsp;
  assign scrub_rsp[ACTION_INDEX] = i_scrub_action_rsp;
  assign o_scrub_action_req = scrub_req[ACTION_INDEX];

  // scrubber and repair engine
  logic repair_valid;
  logic [MEM_ID_W-1:0] repair_mem_id;
  logic [ROW_W-1:0] repair_row;

  sk_scrub #(
      .TREES    (TREES),
      .LEAF_SIZE(LEAF_SIZE),
      .RULES    (RULES)
  ) u_scrub (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_enable       (i_scrub_enable),
      .i_interval     (i_scrub_interval),
      .o_passes       (o_scrub_passes),
      .i_mem_req      (mem_req),
      .i_mem_rsp      (mem_rsp),
      .o_scrub_req    (scrub_req),
      .i_scrub_rsp    (scrub_rsp),
      .o_report       (scrub_report),
      .i_repair_valid (repair_valid),
      .i_repair_mem_id(repair_mem_id),
      .i_repair_row   (repair_row)
  );

  // report arbitration, corrected errors and the log
  sk_ecc_log #(
      .TREES    (TREES),
      .LEAF_SIZE(LEAF_SIZE)
  ) u_log (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_key_report      (key_report),
      .i_scrub_report    (scrub_report),
      .o_repair_valid    (repair_valid),
      .o_repair_mem_id   (repair_mem_id),
      .o_repair_row      (repair_row),
      .o_corrected       (o_corrected),
      .o_corr_last_valid (o_corr_last_valid),
      .o_corr_last_mem_id(o_corr_last_mem_id),
      .o_corr_last_row   (o_corr_last_row),
      .i_ue_pop          (i_ue_pop),
      .o_ue_head_valid   (o_ue_head_valid),
      .o_ue_head_scrub   (o_ue_head_scrub),
      .o_ue_head_mem_id  (o_ue_head_mem_id),
      .o_ue_head_row     (o_ue_head_row),
      .o_ue_count        (o_ue_count),
      .o_ue_lost         (o_ue_lost),
      .o_uncorrectable   (o_uncorrectable),
      .o_log_overflow    (o_log_overflow),
      .o_lost_report     (o_lost_report),
      .o_lost_count      (o_lost_count)
  );

  // injection, held at the named memory until its next write takes it
  logic inject_armed_r;
  logic [MEM_ID_W-1:0] inject_mem_id_r;
  logic inject_two_r;
  logic [INJ_POS_W-1:0] inject_pos0_r;
  logic [INJ_POS_W-1:0] inject_pos1_r;
  logic [MAX_TREES-1:0][TREE_MEMS-1:0] tree_taken;
  logic inject_taken;

  for (genvar pipeline = 0; pipeline < MAX_TREES; pipeline++) begin : g_inj_pipeline
    for (genvar memory = 0; memory < TREE_MEMS; memory++) begin : g_inj_memory
      localparam logic [MEM_ID_W-1:0] MEM_ID = MEM_ID_W'(pipeline * TREE_MEMS + memory);

      always_comb begin
        o_inj[pipeline][memory] = '0;
        o_inj[pipeline][memory].valid = inject_armed_r && (inject_mem_id_r == MEM_ID);
        o_inj[pipeline][memory].two = inject_two_r;
        o_inj[pipeline][memory].pos0 = inject_pos0_r;
        o_inj[pipeline][memory].pos1 = inject_pos1_r;
      end

      assign tree_taken[pipeline][memory] = i_inj_taken[pipeline][memory];
    end
  end

  always_comb begin
    o_action_inj = '0;
    o_action_inj.valid = inject_armed_r && (inject_mem_id_r == MEM_ID_ACTION);
    o_action_inj.two = inject_two_r;
    o_action_inj.pos0 = inject_pos0_r;
    o_action_inj.pos1 = inject_pos1_r;
  end

  assign inject_taken = (|tree_taken) || i_action_inj_taken;

  // a new command wins over a write that takes the old one in the same cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inject_armed_r <= 1'b0;
      inject_mem_id_r <= '0;
      inject_two_r <= 1'b0;
      inject_pos0_r <= '0;
      inject_pos1_r <= '0;
    end else if (i_inject) begin
      inject_armed_r <= i_inject_arm;
      inject_mem_id_r <= i_inject_mem_id;
      inject_two_r <= i_inject_two;
      inject_pos0_r <= i_inject_pos0;
      inject_pos1_r <= i_inject_pos1;
    end else if (inject_taken) begin
      inject_armed_r <= 1'b0;
    end
  end

  assign o_inject_armed = inject_armed_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  a_taken_when_armed :
  assert property (disable iff (!i_rst_n) inject_taken |-> inject_armed_r);

  a_taken_once :
  assert property (disable iff (!i_rst_n) $onehot0({tree_taken, i_action_inj_taken}));

  a_uncorrectable_flagged :
  assert property (disable iff (!i_rst_n) o_log_overflow |-> o_uncorrectable);
`endif

endmodule
