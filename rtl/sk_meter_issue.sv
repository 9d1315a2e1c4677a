module sk_meter_issue
  import sk_pkg::*;
#(
    parameter  int RULES     = 32768,
    parameter  int LANES     = 1,
    localparam int RULE_BITS = $clog2(RULES)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_init_done,
    input  logic       [    LANES-1:0] i_key_read,
    // host command, held until it is done
    input  meter_cmd_t                 i_cmd,
    output logic                       o_cmd_ready,
    input  logic                       i_command_done,
    output meter_op_e                  o_command_op,
    output meter_row_t                 o_command_row,
    input  logic                       i_sweep_enable,
    // a key failed at the loop stage
    input  logic                       i_failed,
    input  logic       [RULE_BITS-1:0] i_failed_row,
    // request stage, in a cycle without a key read
    output logic                       o_repair_go,
    output logic                       o_command_go,
    output logic                       o_sweep_go,
    output logic       [RULE_BITS-1:0] o_row
);

  logic free;
  logic repair_valid_r;
  logic [RULE_BITS-1:0] repair_row_r;
  logic command_busy_r;
  logic command_waiting_r;
  logic command_turn_r;
  logic [RULE_BITS-1:0] command_rule_r;
  logic [RULE_BITS-1:0] sweep_row_r;
  logic taken;

  // A repair goes first, and a waiting command and the sweep take turns.
  assign free = i_init_done && !(|i_key_read);
  assign o_repair_go = free && repair_valid_r;
  assign o_command_go = free && !repair_valid_r && command_waiting_r &&
      (command_turn_r || !i_sweep_enable);
  assign o_sweep_go = free && !repair_valid_r && !o_command_go && i_sweep_enable;

  always_comb begin
    if (o_repair_go) o_row = repair_row_r;
    else if (o_command_go) o_row = command_rule_r;
    else o_row = sweep_row_r;
  end

  // commands
  assign taken = i_cmd.valid && o_cmd_ready;
  assign o_cmd_ready = i_init_done && !command_busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      command_busy_r    <= 1'b0;
      command_waiting_r <= 1'b0;
      command_turn_r    <= 1'b1;
    end else begin
      if (taken) begin
        command_busy_r    <= 1'b1;
        command_waiting_r <= 1'b1;
      end else begin
        if (o_command_go) command_waiting_r <= 1'b0;
        if (i_command_done) command_busy_r <= 1'b0;
      end
      if (o_command_go) command_turn_r <= 1'b0;
      else if (o_sweep_go) command_turn_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (taken) begin
      o_command_op   <= i_cmd.op;
      command_rule_r <= i_cmd.rule_id[RULE_BITS-1:0];
      o_command_row  <= i_cmd.row;
    end
  end

  // sweep
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sweep_row_r <= '0;
    else if (o_sweep_go) sweep_row_r <= sweep_row_r + 1'b1;
  end

  // The repair entry is free again when its repair issues. A failure that
  // finds it taken queues nothing.
  if (LANES > 1) begin : g_repair
    logic fill;

    assign fill = i_failed && (!repair_valid_r || o_repair_go);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) repair_valid_r <= 1'b0;
      else if (fill) repair_valid_r <= 1'b1;
      else if (o_repair_go) repair_valid_r <= 1'b0;
    end

    always_ff @(posedge i_clk) begin
      if (fill) repair_row_r <= i_failed_row;
    end
  end else begin : g_no_repair
    assign repair_valid_r = 1'b0;
    assign repair_row_r   = '0;

    logic unused_failed;
    assign unused_failed = i_failed ^ (^i_failed_row);
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  a_command_held :
  assert property (disable iff (!i_rst_n) i_cmd.valid && !o_cmd_ready |=> i_cmd.valid && $stable(
      i_cmd
  ));

  a_command_done_once :
  assert property (disable iff (!i_rst_n) i_command_done |-> command_busy_r && !command_waiting_r);

  a_one_issue :
  assert property (disable iff (!i_rst_n) $onehot0({o_repair_go, o_command_go, o_sweep_go}));

  a_issue_in_free_slot :
  assert property (disable iff (!i_rst_n) (o_repair_go || o_command_go || o_sweep_go) |->
      !(|i_key_read) && i_init_done);

  a_command_turn :
  assert property (disable iff (!i_rst_n) o_sweep_go && command_waiting_r |=> !o_sweep_go ||
      !command_waiting_r);
`endif

endmodule
