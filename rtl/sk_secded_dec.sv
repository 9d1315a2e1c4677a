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

  // same layout as sk_secded_enc
  localparam int CHECK_W = CW - DATA_W - 1;

  function automatic int data_position(int index);
    int position;
    position = 2;
    for (int i = 0; i <= index; i++) begin
      position++;
      if ((position & (position - 1)) == 0) position++;
    end
    return position;
  endfunction

  function automatic logic [DATA_W-1:0] cover_mask(int check);
    logic [DATA_W-1:0] mask;
    int position;
    mask = '0;
    position = 2;
    for (int i = 0; i < DATA_W; i++) begin
      position++;
      if ((position & (position - 1)) == 0) position++;
      mask[i] = 1'((position >> check) & 1);
    end
    return mask;
  endfunction

  localparam int LAST_POSITION = data_position(DATA_W - 1);

  logic [DATA_W-1:0] data;
  logic [CHECK_W-1:0] stored_check;
  logic [CHECK_W-1:0] syndrome;
  logic parity_error;
  logic position_valid;
  logic [DATA_W-1:0] flip;
  logic [CHECK_W-1:0] check_flip;
  logic parity_flip;

  assign data = i_code[DATA_W-1:0];
  assign stored_check = i_code[DATA_W+:CHECK_W];

  // syndrome
  for (genvar j = 0; j < CHECK_W; j++) begin : g_syndrome
    localparam logic [DATA_W-1:0] COVER = cover_mask(j);
    assign syndrome[j] = stored_check[j] ^ (^(data & COVER));
  end

  assign parity_error   = ^i_code;

  // three or more flipped bits can point past the last data position
  assign position_valid = (syndrome <= CHECK_W'(LAST_POSITION)) || $onehot(syndrome);

  // correction
  for (genvar i = 0; i < DATA_W; i++) begin : g_flip
    localparam logic [CHECK_W-1:0] POSITION = CHECK_W'(data_position(i));
    assign flip[i] = parity_error && (syndrome == POSITION);
  end

  // a lone check or parity bit in error is corrected in the codeword only
  for (genvar j = 0; j < CHECK_W; j++) begin : g_check_flip
    localparam logic [CHECK_W-1:0] POSITION = CHECK_W'(1 << j);
    assign check_flip[j] = parity_error && (syndrome == POSITION);
  end

  assign parity_flip = parity_error && (syndrome == '0);

  assign o_data = data ^ flip;
  assign o_code = {i_code[CW-1] ^ parity_flip, stored_check ^ check_flip, o_data};
  assign o_corrected = parity_error && position_valid;
  assign o_uncorrectable = parity_error ? !position_valid : (syndrome != '0);

endmodule
