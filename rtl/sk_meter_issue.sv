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
    // keys that failed at the loop stage
    input  logic                       i_fail          [        LANES],
    input  logic       [RULE_BITS-1:0] i_fail_rule     [        LANES],
    // repair entries, held from the cycle after a failure until the repair
    // has passed the correct stage, and failures that found both held
    output logic                       o_repair_held   [METER_REPAIRS],
    output logic       [RULE_BITS-1:0] o_repair_rule   [METER_REPAIRS],
    output logic                       o_repair_refused[        LANES],
    // request stage, in a cycle without a key read
    output logic                       o_repair_go,
    output logic                       o_command_go,
    output logic                       o_sweep_go,
    output logic       [RULE_BITS-1:0] o_row
);

  logic free;
  logic repair_waiting;
  logic [RULE_BITS-1:0] repair_next;
  logic command_busy_r;
  logic command_waiting_r;
  logic command_turn_r;
  logic [RULE_BITS-1:0] command_rule_r;
  logic [RULE_BITS-1:0] sweep_row_r;
  logic taken;

  // A repair goes first, and a waiting command and the sweep take turns.
  assign free = i_init_done && !(|i_key_read);
  assign o_repair_go = free && repair_waiting;
  assign o_command_go = free && !repair_waiting && command_waiting_r &&
      (command_turn_r || !i_sweep_enable);
  assign o_sweep_go = free && !repair_waiting && !o_command_go && i_sweep_enable;

  always_comb begin
    if (o_repair_go) o_row = repair_next;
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

  // Two entries, issued oldest first. An entry stays held while its repair
  // reads, because the rows that keys take from it are not in the banks yet.
  // A failure that finds both entries held queues nothing.
  if (LANES > 1) begin : g_repair
    logic [METER_REPAIRS-1:0] held_r;
    logic [METER_REPAIRS-1:0] issued_r;
    logic [RULE_BITS-1:0] rule_r[METER_REPAIRS];
    logic older_r;
    // entry of the repair at the read and at the correct stage
    logic [METER_REPAIRS-1:0] read_r;
    logic [METER_REPAIRS-1:0] correct_r;
    logic [METER_REPAIRS-1:0] queued;
    logic [METER_REPAIRS-1:0] pick;
    logic [METER_REPAIRS-1:0] go;
    logic [METER_REPAIRS-1:0] fill;
    logic [RULE_BITS-1:0] fill_rule[METER_REPAIRS];
    logic refused[LANES];

    assign queued = held_r & ~issued_r;
    assign repair_waiting = (queued != '0);
    assign pick = (queued == '1) ? METER_REPAIRS'(1) << older_r : queued;
    assign go = o_repair_go ? pick : '0;
    assign repair_next = pick[1] ? rule_r[1] : rule_r[0];

    // lane 0 takes the first free entry, lane 1 the next
    always_comb begin
      logic [METER_REPAIRS-1:0] open;
      open = ~held_r | correct_r;
      fill = '0;
      fill_rule = rule_r;
      for (int lane = 0; lane < LANES; lane++) begin
        logic placed;
        placed = 1'b0;
        for (int entry = 0; entry < METER_REPAIRS; entry++) begin
          if (i_fail[lane] && open[entry] && !placed) begin
            fill[entry] = 1'b1;
            fill_rule[entry] = i_fail_rule[lane];
            open[entry] = 1'b0;
            placed = 1'b1;
          end
        end
        refused[lane] = i_fail[lane] && !placed;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        held_r <= '0;
        issued_r <= '0;
        read_r <= '0;
        correct_r <= '0;
        older_r <= 1'b0;
      end else begin
        read_r <= go;
        correct_r <= read_r;
        for (int entry = 0; entry < METER_REPAIRS; entry++) begin
          if (fill[entry]) begin
            held_r[entry]   <= 1'b1;
            issued_r[entry] <= 1'b0;
          end else begin
            if (correct_r[entry]) held_r[entry] <= 1'b0;
            if (go[entry]) issued_r[entry] <= 1'b1;
          end
        end
        if (fill == '1) older_r <= 1'b0;
        else if (fill[0]) older_r <= 1'b1;
        else if (fill[1]) older_r <= 1'b0;
      end
    end

    always_ff @(posedge i_clk) begin
      rule_r <= fill_rule;
    end

    for (genvar entry = 0; entry < METER_REPAIRS; entry++) begin : g_entry
      assign o_repair_held[entry] = held_r[entry];
      assign o_repair_rule[entry] = rule_r[entry];
    end

    assign o_repair_refused = refused;

  end else begin : g_no_repair
    assign repair_waiting = 1'b0;
    assign repair_next = '0;
    assign o_repair_refused = '{default: 1'b0};

    for (genvar entry = 0; entry < METER_REPAIRS; entry++) begin : g_entry
      assign o_repair_held[entry] = 1'b0;
      assign o_repair_rule[entry] = '0;
    end

    logic unused_fail;
    assign unused_fail = i_fail[0] ^ (^i_fail_rule[0]);
  end

  if (METER_REPAIRS != 2) begin : g_repairs_check
    $error("the repair queue holds two entries, not %0d", METER_REPAIRS);
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  a_command_held :
  assert property (disable iff (!i_rst_n)
      i_rst_n && i_cmd.valid && !o_cmd_ready |=> i_cmd.valid && $stable(
      i_cmd
  ));

  a_command_done_once :
  assert property (disable iff (!i_rst_n) i_command_done |-> command_busy_r && !command_waiting_r);

  a_one_issue :
  assert property (disable iff (!i_rst_n) $onehot0({o_repair_go, o_command_go, o_sweep_go}));

  a_issue_in_free_slot :
  assert property (disable iff (!i_rst_n) (o_repair_go || o_command_go || o_sweep_go) |->
      !(|i_key_read) && i_init_done);

  // keys on a held row take the entry's row, so they never fail on it
  if (LANES > 1) begin : g_repair_check
    a_rows_distinct :
    assert property (disable iff (!i_rst_n) g_repair.held_r == '1 |->
        g_repair.rule_r[0] != g_repair.rule_r[1]);
  end

  a_command_turn :
  assert property (disable iff (!i_rst_n)
      i_rst_n && o_sweep_go && command_waiting_r |=> !o_sweep_go ||
      !command_waiting_r);
`endif

endmodule
