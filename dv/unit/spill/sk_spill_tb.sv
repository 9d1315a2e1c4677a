module sk_spill_tb
  import sk_pkg::*;
#(
    parameter int PROFILES = 16,
    parameter int SPILL = 64
) (
    input logic clk,
    input logic rst_n,

    // key entering the root stage
    input logic               key_valid,
    input logic               key_bad,
    input logic [EPOCH_W-1:0] key_epoch,
    input logic [  KEY_W-1:0] key_data,

    // bank control
    input  logic                     load_valid,
    input  logic [SPILL_INDEX_W-1:0] load_entry,
    input  logic [    PROFILE_W-1:0] load_owner,
    input  logic [SPILL_ENTRY_W-1:0] load_data,
    output logic                     load_ok,
    input  logic                     disarm_valid,
    input  logic [SPILL_INDEX_W-1:0] disarm_entry,
    input  logic                     commit_point_valid,
    input  logic                     commit_apply_valid,
    input  logic [    PROFILE_W-1:0] commit_profile,
    input  logic                     commit_spill,
    input  logic [      EPOCH_W-1:0] commit_epoch,
    input  logic [      EPOCH_W-1:0] drain_root_epoch,
    input  logic                     drain_busy,
    input  logic [      EPOCH_W-1:0] drain_oldest_epoch,
    input  logic [SPILL_INDEX_W-1:0] select,
    output logic [             31:0] state,

    // result and the key beside it
    output logic                     result_hit,
    output logic [       PRIO_W-1:0] result_prio,
    output logic [    RULE_ID_W-1:0] result_rule_id,
    output logic [ACTION_DATA_W-1:0] result_action,
    output logic                     merge_valid,
    output logic [             15:0] merge_tag
);

  line_t line[LATENCY];
  line_t root_line;
  commit_evt_t commit_point;
  commit_evt_t commit_apply;
  spill_result_t result;

  // the key line as the rest of the pipeline would carry it
  always_comb begin
    root_line = '0;
    root_line.valid = key_valid;
    root_line.bad_key = key_bad;
    root_line.epoch = key_epoch;
    root_line.key = key_t'(key_data);
  end

  always_ff @(posedge clk) begin
    for (int stage = STAGE_ROOT + 1; stage < LATENCY; stage++) begin
      if (!rst_n) line[stage].valid <= 1'b0;
      else line[stage].valid <= line[stage-1].valid;
      line[stage].bad_key <= line[stage-1].bad_key;
      line[stage].epoch <= line[stage-1].epoch;
      line[stage].default_action <= line[stage-1].default_action;
      line[stage].fail_action <= line[stage-1].fail_action;
      line[stage].key <= line[stage-1].key;
    end
  end

  always_comb begin
    for (int stage = 0; stage < STAGE_ROOT; stage++) line[stage] = '0;
    line[STAGE_ROOT] = root_line;
  end

  always_comb begin
    commit_point = '0;
    commit_point.valid = commit_point_valid;
    commit_point.profile = commit_profile;
    commit_point.spill = commit_spill;
    commit_point.epoch = commit_epoch;
    commit_apply = '0;
    commit_apply.valid = commit_apply_valid;
    commit_apply.profile = commit_profile;
    commit_apply.spill = commit_spill;
    commit_apply.epoch = commit_epoch;
  end

  sk_spill #(
      .PROFILES(PROFILES),
      .SPILL   (SPILL)
  ) u_spill (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_line(line),
      .o_result(result),
      .i_load('{valid: load_valid, entry: load_entry, owner: load_owner, data: load_data}),
      .o_load_ok(load_ok),
      .i_disarm('{valid: disarm_valid, entry: disarm_entry}),
      .i_commit_point(commit_point),
      .i_commit_apply(commit_apply),
      .i_drain(
      '{root_epoch: drain_root_epoch, busy: drain_busy, oldest_epoch: drain_oldest_epoch}
      ),
      .i_select(select),
      .o_state(state)
  );

  assign result_hit = result.hit;
  assign result_prio = result.prio;
  assign result_rule_id = result.rule_id;
  assign result_action = result.action;
  assign merge_valid = line[STAGE_MERGE].valid;
  assign merge_tag = line[STAGE_MERGE].key.tag;

endmodule
