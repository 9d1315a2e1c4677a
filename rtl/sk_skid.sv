module sk_skid #(
    parameter int WIDTH = 8
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data
);

  logic out_valid_r;
  logic out_valid_nxt;
  logic skid_valid_r;
  logic skid_valid_nxt;
  logic [WIDTH-1:0] out_data_r;
  logic [WIDTH-1:0] skid_data_r;
  logic accept;
  logic out_free;
  logic load_out;
  logic load_skid;

  // o_ready comes from a flop, so an input beat that meets a stalled output waits in the skid slot
  assign o_ready = !skid_valid_r;
  assign accept = i_valid && o_ready;
  assign out_free = !out_valid_r || i_ready;
  assign load_out = out_free && (skid_valid_r || accept);
  assign load_skid = !out_free && accept;

  always_comb begin
    out_valid_nxt  = out_free ? (skid_valid_r || accept) : 1'b1;
    skid_valid_nxt = out_free ? 1'b0 : (skid_valid_r || accept);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      out_valid_r  <= out_valid_nxt;
      skid_valid_r <= skid_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_out) out_data_r <= skid_valid_r ? skid_data_r : i_data;
    if (load_skid) skid_data_r <= i_data;
  end

  assign o_valid = out_valid_r;
  assign o_data  = out_data_r;

`ifndef SYNTHESIS
  a_input_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !o_ready |=> i_valid && $stable(
      i_data
  ));

  a_output_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
`endif

endmodule
