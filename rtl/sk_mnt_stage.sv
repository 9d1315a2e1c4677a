module sk_mnt_stage
  import sk_pkg::*;
(
    input  logic     i_clk,
    input  logic     i_rst_n,
    input  logic     i_take,
    input  mnt_cmd_t i_cmd,
    output mnt_cmd_t o_cmd
);

  mnt_cmd_t cmd_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) cmd_r.valid <= 1'b0;
    else cmd_r.valid <= i_take;
  end

  // the row data loads only with a command, to save its clock power
  always_ff @(posedge i_clk) begin
    if (i_take) begin
      cmd_r.scrub  <= i_cmd.scrub;
      cmd_r.mem_id <= i_cmd.mem_id;
      cmd_r.row    <= i_cmd.row;
      cmd_r.inj    <= i_cmd.inj;
      cmd_r.data   <= i_cmd.data;
    end
  end

  assign o_cmd = cmd_r;

`ifndef SYNTHESIS
  a_take_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> i_cmd.valid);

  a_stage_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_take |=> o_cmd == $past(
      i_cmd
  ));
`endif

endmodule
