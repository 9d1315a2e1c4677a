module sk_cut_index
  import sk_pkg::*;
(
    input  logic       [     ADDR_W-1:0] i_src_addr,
    input  logic       [     ADDR_W-1:0] i_dst_addr,
    input  cut_param_t                   i_param,
    output logic       [CUT_INDEX_W-1:0] o_index
);

  // the bits from shift up, where bits past 127 read as zero
  function automatic logic [CUT_INDEX_W-1:0] address_field(logic [ADDR_W-1:0] address,
                                                           logic [6:0] shift, logic [3:0] bits);
    logic [CUT_INDEX_W-1:0] low;
    logic [CUT_INDEX_W-1:0] mask;
    low  = CUT_INDEX_W'(address >> shift);
    mask = ~({CUT_INDEX_W{1'b1}} << bits);
    return low & mask;
  endfunction

  logic [CUT_INDEX_W-1:0] src_field;
  logic [CUT_INDEX_W-1:0] dst_field;

  assign src_field = address_field(i_src_addr, i_param.src_shift, i_param.src_bits);
  assign dst_field = address_field(i_dst_addr, i_param.dst_shift, i_param.dst_bits);

  // a shift of eight or more leaves no source bit in the index
  assign o_index   = CUT_INDEX_W'((2 * CUT_INDEX_W)'(src_field) << i_param.dst_bits) | dst_field;

endmodule
