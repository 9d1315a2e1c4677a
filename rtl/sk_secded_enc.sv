module sk_secded_enc #(
    parameter  int DATA_W = 64,
    localparam int CW     = sk_pkg::secded_cw_width(DATA_W)
) (
    input  logic [DATA_W-1:0] i_data,
    output logic [    CW-1:0] o_code
);

  // codeword {parity, check, data}: data bit i takes the i-th hamming position
  // from 3 up that is no power of two, and the parity bit makes the word even
  localparam int CHECK_W = CW - DATA_W - 1;

  // bit j of each data position, or for j = CHECK_W the parity of position weight
  function automatic logic [DATA_W-1:0] cover_mask(int check);
    int position;
    logic [DATA_W-1:0] mask;
    mask = '0;
    position = 2;
    for (int i = 0; i < DATA_W; i++) begin
      position++;
      if ((position & (position - 1)) == 0) position++;
      if (check < CHECK_W) mask[i] = 1'((position >> check) & 1);
      else mask[i] = ~^position;
    end
    return mask;
  endfunction

  logic [CHECK_W-1:0] check;
  logic               parity;

  for (genvar j = 0; j < CHECK_W; j++) begin : g_check
    localparam logic [DATA_W-1:0] COVER = cover_mask(j);
    assign check[j] = ^(i_data & COVER);
  end

  // a data bit of even position weight is counted an odd number of times in total
  localparam logic [DATA_W-1:0] PARITY_COVER = cover_mask(CHECK_W);
  assign parity = ^(i_data & PARITY_COVER);

  assign o_code = {parity, check, i_data};

endmodule
