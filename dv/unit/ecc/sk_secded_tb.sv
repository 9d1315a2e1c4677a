module sk_secded_tb #(
    parameter  int DATA_W = 64,
    localparam int CW     = sk_pkg::secded_cw_width(DATA_W)
) (
    input  logic [DATA_W-1:0] i_data,
    output logic [    CW-1:0] o_code,
    input  logic [    CW-1:0] i_code,
    output logic [DATA_W-1:0] o_data,
    output logic              o_corrected,
    output logic              o_uncorrectable
);

  sk_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data(i_data),
      .o_code(o_code)
  );

  sk_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_code         (i_code),
      .o_data         (o_data),
      .o_corrected    (o_corrected),
      .o_uncorrectable(o_uncorrectable)
  );

endmodule
