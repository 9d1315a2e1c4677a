module sk_cut
  import sk_pkg::*;
#(
    parameter level_e                LEVEL       = LEVEL_CUT0,
    parameter int                    DEPTH       = 8192,
    parameter logic   [MEM_ID_W-1:0] MEM_ID      = '0,
    parameter int                    LANE        = 0,
    parameter int                    IMAGE_DEPTH = 1
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    // only some fields of the key line are read here
    // verilator lint_off UNUSEDSIGNAL
    input  line_t                         i_line_address,
    input  line_t                         i_line_decode,
    // verilator lint_on UNUSEDSIGNAL
    input  pointer_t                      i_pointer,
    input  logic                          i_next_lookup,
    input  level_e                        i_next_level,
    input  logic        [CUT_INDEX_W-1:0] i_index,
    input  logic                          i_error,
    output pointer_t                      o_pointer,
    output pointer_t                      o_next_pointer,
    output logic        [CUT_INDEX_W-1:0] o_index,
    output logic                          o_error,
    input  mnt_cmd_t                      i_mnt_cmd,
    output mnt_status_t                   o_mnt_status,
    output ecc_report_t                   o_report,
    output logic                          o_init_done
);

  localparam int ROW_BITS = $clog2(DEPTH);
  localparam int HIGH_W = ROW_W - CUT_INDEX_W;
  localparam int PREFIX_LEVELS = $clog2(CUT_INDEX_W);

  // The index arrives late in the address stage, so only the low byte of the
  // row waits for it, through a prefix carry tree. The high byte picks the
  // base or the base plus one, both of which are ready early.
  function automatic logic [ROW_W-1:0] add_index(logic [ROW_W-1:0] base,
                                                 logic [CUT_INDEX_W-1:0] index);
    logic [CUT_INDEX_W-1:0] half_sum;
    logic [CUT_INDEX_W-1:0] carry;
    logic [CUT_INDEX_W-1:0] chain;
    logic [HIGH_W-1:0] high;
    half_sum = base[CUT_INDEX_W-1:0] ^ index;
    carry = base[CUT_INDEX_W-1:0] & index;
    chain = half_sum;
    for (int level = 0; level < PREFIX_LEVELS; level++) begin
      for (int bit_index = CUT_INDEX_W - 1; bit_index >= (1 << level); bit_index--) begin
        carry[bit_index] = carry[bit_index] | (chain[bit_index] & carry[bit_index-(1<<level)]);
        chain[bit_index] = chain[bit_index] & chain[bit_index-(1<<level)];
      end
    end
    high = carry[CUT_INDEX_W-1] ? base[ROW_W-1:CUT_INDEX_W] + 1'b1 : base[ROW_W-1:CUT_INDEX_W];
    return {high, half_sum ^ {carry[CUT_INDEX_W-2:0], 1'b0}};
  endfunction

  // address stage
  logic [ROW_BITS-1:0] row;

  assign row = ROW_BITS'(add_index(i_pointer.address, i_index));

  // memory, read and decode stages
  logic                       decode_read;
  logic                       decode_fail;
  logic      [CUT_DATA_W-1:0] decode_word;
  cut_word_t                  word;

  sk_tree_level #(
      .LEVEL(LEVEL),
      .DEPTH(DEPTH),
      .DATA_W(CUT_DATA_W),
      .MEM_ID(MEM_ID),
      .LANE(LANE),
      .IMAGE_DEPTH(IMAGE_DEPTH)
  ) u_level (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_line_address(i_line_address),
      .i_line_decode (i_line_decode),
      .i_pointer     (i_pointer),
      .i_row         (row),
      .i_next_lookup (i_next_lookup),
      .i_next_level  (i_next_level),
      .i_error       (i_error),
      .o_decode_read (decode_read),
      .o_decode_fail (decode_fail),
      .o_decode_word (decode_word),
      .i_child       (word.pointer),
      .o_pointer     (o_pointer),
      .o_next_pointer(o_next_pointer),
      .o_error       (o_error),
      .i_mnt_cmd     (i_mnt_cmd),
      .o_mnt_status  (o_mnt_status),
      .o_report      (o_report),
      .o_init_done   (o_init_done)
  );

  assign word = cut_word_t'(decode_word);

  // index beside the pointer
  logic [CUT_INDEX_W-1:0] index_read_r;
  logic [CUT_INDEX_W-1:0] index_decode_r;

  always_ff @(posedge i_clk) begin
    index_read_r   <= i_index;
    index_decode_r <= index_read_r;
  end

  // the index into the next cut level is taken here, from the key two stages on,
  // to keep the field extraction out of that level's address stage
  logic [CUT_INDEX_W-1:0] next_index;

  sk_cut_index u_next_index (
      .i_src_addr(i_line_decode.key.src_addr),
      .i_dst_addr(i_line_decode.key.dst_addr),
      .i_param   (word.param),
      .o_index   (next_index)
  );

  // next index
  logic [CUT_INDEX_W-1:0] index_nxt;
  logic [CUT_INDEX_W-1:0] index_r;

  always_comb begin
    index_nxt = index_decode_r;
    if (decode_fail) index_nxt = '0;
    else if (decode_read) index_nxt = next_index;
  end

  always_ff @(posedge i_clk) begin
    index_r <= index_nxt;
  end

  assign o_index = index_r;

  if (LEVEL != LEVEL_CUT0 && LEVEL != LEVEL_CUT1) begin : g_level_check
    $error("cut level built for level code %0d", LEVEL);
  end

`ifndef SYNTHESIS
  // a key at cut level 1 that this level does not read keeps its index
  logic passes;

  assign passes = i_line_address.valid && !i_error && i_pointer.level == LEVEL_CUT1 &&
      (i_line_address.bad_key || LEVEL != LEVEL_CUT1);

  a_index_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && passes |-> ##3 o_index == $past(
      i_index, 3
  ));
`endif

endmodule
