module sk_cut_index
  import sk_pkg::*;
(
    input  logic       [     ADDR_W-1:0] i_src_addr,
    input  logic       [     ADDR_W-1:0] i_dst_addr,
    input  cut_param_t                   i_param,
    output logic       [CUT_INDEX_W-1:0] o_index
);

  localparam int SHIFT_W = 7;
  localparam int BITS_W = 4;
  localparam int FINE_W = $clog2(CUT_INDEX_W);
  localparam int COARSE_W = SHIFT_W - FINE_W;
  localparam int GROUPS = 1 << COARSE_W;
  localparam int WINDOW_W = 2 * CUT_INDEX_W - 1;

  // The shift and count fields come from a register with a large fanout, so
  // they are decoded to one-hot selects and the bits are picked by AND-OR
  // trees. The coarse select takes a window of 15 bits at a byte boundary and
  // the fine select takes 8 bits from it. Bits past 127 read as zero.
  function automatic logic [CUT_INDEX_W-1:0] address_field(logic [ADDR_W-1:0] address,
                                                           logic [SHIFT_W-1:0] shift);
    logic [ADDR_W+WINDOW_W-1:0] padded;
    logic [WINDOW_W-1:0] window;
    logic [CUT_INDEX_W-1:0] field;
    padded = {{WINDOW_W{1'b0}}, address};
    window = '0;
    for (int group = 0; group < GROUPS; group++) begin
      if (shift[SHIFT_W-1:FINE_W] == COARSE_W'(group)) begin
        window = window | padded[group*CUT_INDEX_W+:WINDOW_W];
      end
    end
    field = '0;
    for (int fine = 0; fine < CUT_INDEX_W; fine++) begin
      if (shift[FINE_W-1:0] == FINE_W'(fine)) field = field | window[fine+:CUT_INDEX_W];
    end
    return field;
  endfunction

  // low bits set, and all eight for a count of eight or more
  function automatic logic [CUT_INDEX_W-1:0] low_mask(logic [BITS_W-1:0] bits);
    return ~({CUT_INDEX_W{1'b1}} << bits);
  endfunction

  logic [CUT_INDEX_W-1:0] src_field;
  logic [CUT_INDEX_W-1:0] dst_field;
  logic [CUT_INDEX_W-1:0] index;

  assign src_field = address_field(i_src_addr, i_param.src_shift) & low_mask(i_param.src_bits);
  assign dst_field = address_field(i_dst_addr, i_param.dst_shift) & low_mask(i_param.dst_bits);

  // source bits above the destination bits, none for a count of eight or more
  always_comb begin
    index = dst_field;
    for (int offset = 0; offset < CUT_INDEX_W; offset++) begin
      if (i_param.dst_bits == BITS_W'(offset)) index = index | (src_field << offset);
    end
  end

  assign o_index = index;

endmodule
