module sk_secded_fv
  import sk_pkg::*;
#(
    parameter int DATA_W = 68
) (
    input logic [DATA_W-1:0] i_data
);

  localparam int CW = secded_cw_width(DATA_W);

  logic [CW-1:0] code;
  logic [DATA_W-1:0] data;
  logic [CW-1:0] corrected_code;
  logic corrected;
  logic uncorrectable;

  sk_secded_enc #(
      .DATA_W(DATA_W)
  ) u_encode (
      .i_data(i_data),
      .o_code(code)
  );

  sk_secded_dec #(
      .DATA_W(DATA_W)
  ) u_decode (
      .i_code         (code),
      .o_data         (data),
      .o_code         (corrected_code),
      .o_corrected    (corrected),
      .o_uncorrectable(uncorrectable)
  );

  // every codeword that the encoder writes decodes to its data without an error
  always_comb begin
    assert (data == i_data);
    assert (corrected_code == code);
    assert (!corrected && !uncorrectable);
  end

endmodule
