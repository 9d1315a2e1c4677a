module sk_csr_meter
  import sk_pkg::*;
  import sk_csr_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // writes at the port handshake
    input logic                  i_port_write,
    input logic [CSR_WORD_W-1:0] i_port_word,
    input logic [          31:0] i_port_data,

    // meter command of the decoded write, whose data the port holds
    input  logic                  i_cmd_start,
    input  logic           [31:0] i_cmd_data,
    output meter_cmd_t            o_cmd,
    input  logic                  i_cmd_ready,
    input  meter_cmd_rsp_t        i_cmd_rsp,
    output logic                  o_cmd_error,

    // profiles, clocks and sweep
    output meter_profile_t               o_profiles    [METER_PROFILES],
    input  logic           [METER_W-1:0] i_peak_clock  [METER_PROFILES],
    input  logic           [METER_W-1:0] i_commit_clock[METER_PROFILES],
    output logic                         o_sweep_enable,
    input  logic           [       31:0] i_sweep_passes,

    // the register that the read port samples
    input  reg_e                    i_read_reg,
    input  logic [RATE_CLASS_W-1:0] i_read_profile,
    output logic [            31:0] o_read_data
);

  localparam int DATA_W = 32;
  localparam int OP_LSB = 16;
  localparam int OP_MSB = OP_LSB + $bits(meter_op_e) - 1;
  localparam int SWEEP_BIT = 0;
  localparam int RED_DROP_BIT = 0;

  // command row and control
  logic [RATE_CLASS_W-1:0] class_r;
  logic [METER_W-1:0] peak_finish_r;
  logic [METER_W-1:0] commit_finish_r;
  logic sweep_r;
  logic cmd_valid_r;
  logic cmd_read;
  logic read_done;

  assign cmd_read  = meter_op_e'(i_cmd_data[OP_LSB+:$bits(meter_op_e)]) == METER_OP_READ;
  assign read_done = i_cmd_rsp.done && cmd_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      class_r <= '0;
      peak_finish_r <= '0;
      commit_finish_r <= '0;
      sweep_r <= 1'b1;
    end else if (read_done) begin
      class_r <= i_cmd_rsp.row.rate_class;
      peak_finish_r <= i_cmd_rsp.row.peak_finish;
      commit_finish_r <= i_cmd_rsp.row.commit_finish;
    end else if (i_port_write) begin
      if (word_is(i_port_word, CSR_METER_CLASS)) class_r <= i_port_data[RATE_CLASS_W-1:0];
      if (word_is(i_port_word, CSR_METER_PEAK_FINISH)) peak_finish_r <= i_port_data;
      if (word_is(i_port_word, CSR_METER_COMMIT_FINISH)) commit_finish_r <= i_port_data;
      if (word_is(i_port_word, CSR_METER_CONTROL)) sweep_r <= i_port_data[SWEEP_BIT];
    end
  end

  // offered from the cycle after the decode until the meter takes it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cmd_valid_r <= 1'b0;
    else if (i_cmd_start) cmd_valid_r <= 1'b1;
    else if (i_cmd_ready) cmd_valid_r <= 1'b0;
  end

  always_comb begin
    o_cmd.valid = cmd_valid_r;
    o_cmd.op = meter_op_e'(i_cmd_data[OP_LSB+:$bits(meter_op_e)]);
    o_cmd.rule_id = i_cmd_data[RULE_ID_W-1:0];
    o_cmd.row.rate_class = class_r;
    o_cmd.row.peak_finish = peak_finish_r;
    o_cmd.row.commit_finish = commit_finish_r;
  end

  assign o_cmd_error = read_done && i_cmd_rsp.uncorrectable;

  // only the rule ID and the op are taken from the command word
  logic unused_data;
  assign unused_data = ^{i_cmd_data[DATA_W-1:OP_MSB+1], i_cmd_data[OP_LSB-1:RULE_ID_W]};
  assign o_sweep_enable = sweep_r;

  // staged profiles 1 to 15
  logic [RATE_CLASS_W-1:0] port_profile;

  assign port_profile = i_port_word[CSR_METER_FIELD_W+:RATE_CLASS_W];

  for (genvar profile = 0; profile < METER_PROFILES; profile++) begin : g_profile
    if (profile == 0) begin : g_unused
      assign o_profiles[profile] = '0;
    end else begin : g_staged
      meter_profile_t profile_r;
      logic profile_write;

      assign profile_write = i_port_write && port_profile == RATE_CLASS_W'(profile);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          profile_r <= '0;
        end else if (profile_write) begin
          if (meter_field_is(i_port_word, CSR_METER_PEAK_RATE)) begin
            profile_r.peak_rate <= i_port_data[METER_RATE_W-1:0];
          end
          if (meter_field_is(i_port_word, CSR_METER_COMMIT_RATE)) begin
            profile_r.commit_rate <= i_port_data[METER_RATE_W-1:0];
          end
          if (meter_field_is(i_port_word, CSR_METER_PEAK_BURST)) begin
            profile_r.peak_burst <= i_port_data[METER_BURST_W-1:0];
          end
          if (meter_field_is(i_port_word, CSR_METER_COMMIT_BURST)) begin
            profile_r.commit_burst <= i_port_data[METER_BURST_W-1:0];
          end
          if (meter_field_is(i_port_word, CSR_METER_PROFILE_CONTROL)) begin
            profile_r.red_drop <= i_port_data[RED_DROP_BIT];
          end
        end
      end

      assign o_profiles[profile] = profile_r;
    end
  end

  // read data, sampled in the cycle after the address handshake
  meter_profile_t read_profile;

  assign read_profile = o_profiles[i_read_profile];

  always_comb begin
    o_read_data = '0;
    unique case (i_read_reg)
      REG_METER_CLASS: o_read_data[RATE_CLASS_W-1:0] = class_r;
      REG_METER_PEAK_FINISH: o_read_data = peak_finish_r;
      REG_METER_COMMIT_FINISH: o_read_data = commit_finish_r;
      REG_METER_CONTROL: o_read_data[SWEEP_BIT] = sweep_r;
      REG_METER_SWEEP: o_read_data = i_sweep_passes;
      REG_METER_PEAK_RATE: o_read_data[METER_RATE_W-1:0] = read_profile.peak_rate;
      REG_METER_COMMIT_RATE: o_read_data[METER_RATE_W-1:0] = read_profile.commit_rate;
      REG_METER_PEAK_BURST: o_read_data[METER_BURST_W-1:0] = read_profile.peak_burst;
      REG_METER_COMMIT_BURST: o_read_data[METER_BURST_W-1:0] = read_profile.commit_burst;
      REG_METER_PROFILE_CONTROL: o_read_data[RED_DROP_BIT] = read_profile.red_drop;
      REG_METER_PEAK_CLOCK: o_read_data = DATA_W'(i_peak_clock[i_read_profile]);
      REG_METER_COMMIT_CLOCK: o_read_data = DATA_W'(i_commit_clock[i_read_profile]);
      default: o_read_data = '0;
    endcase
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  logic waiting_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) waiting_r <= 1'b0;
    else if (i_cmd_start) waiting_r <= 1'b1;
    else if (i_cmd_rsp.done) waiting_r <= 1'b0;
  end

  // the meter answers only the command it took
  a_done_expected :
  assert property (disable iff (!i_rst_n) i_cmd_rsp.done |-> waiting_r && !cmd_valid_r);

  a_start_idle :
  assert property (disable iff (!i_rst_n) i_cmd_start |-> !waiting_r);

  a_cmd_held :
  assert property (disable iff (!i_rst_n)
      i_rst_n && o_cmd.valid && !i_cmd_ready |=> o_cmd.valid && $stable(
      o_cmd
  ));

  a_cmd_legal :
  assert property (disable iff (!i_rst_n)
      o_cmd.valid |-> o_cmd.op inside {METER_OP_READ, METER_OP_WRITE, METER_OP_RESET});

  // a read of an uncorrectable row returns the full row
  a_uncorrectable_row_full :
  assert property (disable iff (!i_rst_n) o_cmd_error |-> i_cmd_rsp.row == '0);

  a_no_port_write_while_waiting :
  assert property (disable iff (!i_rst_n) waiting_r |-> !i_port_write);
`endif

endmodule
