// The meter proofs read these in place of the codec, because its parity trees take
// the solver most of its time. Without injection every stored codeword comes from the
// encoder or is zero, and the codec tasks prove that the codec gives back the data of
// every such codeword without an error, as these do.
module sk_secded_enc #(
    parameter  int DATA_W = 64,
    localparam int CW     = sk_pkg::secded_cw_width(DATA_W)
) (
    input  logic [DATA_W-1:0] i_data,
    output logic [    CW-1:0] o_code
);
  assign o_code = CW'(i_data);
endmodule

module sk_secded_dec #(
    parameter  int DATA_W = 64,
    localparam int CW     = sk_pkg::secded_cw_width(DATA_W)
) (
    input  logic [    CW-1:0] i_code,
    output logic [DATA_W-1:0] o_data,
    output logic [    CW-1:0] o_code,
    output logic              o_corrected,
    output logic              o_uncorrectable
);
  assign o_data = i_code[DATA_W-1:0];
  assign o_code = i_code;
  assign o_corrected = 1'b0;
  assign o_uncorrectable = 1'b0;
endmodule
