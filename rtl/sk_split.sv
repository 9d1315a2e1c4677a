module sk_split
  import sk_pkg::*;
#(
    parameter level_e                LEVEL       = LEVEL_SPLIT0,
    parameter int                    DEPTH       = 1024,
    parameter logic   [MEM_ID_W-1:0] MEM_ID      = '0,
    parameter int                    LANE        = 0,
    parameter int                    IMAGE_DEPTH = 1
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    // only some fields of the key line are read here
    // verilator lint_off UNUSEDSIGNAL
    input  line_t       i_line_address,
    input  line_t       i_line_decode,
    // verilator lint_on UNUSEDSIGNAL
    input  pointer_t    i_pointer,
    input  logic        i_next_lookup,
    input  level_e      i_next_level,
    input  logic        i_error,
    output pointer_t    o_pointer,
    output pointer_t    o_next_pointer,
    output logic        o_error,
    input  mnt_cmd_t    i_mnt_cmd,
    output mnt_status_t o_mnt_status,
    output ecc_report_t o_report,
    output logic        o_init_done
);

  localparam int ROW_BITS = $clog2(DEPTH);

  // memory, read and decode stages
  logic        [SPLIT_DATA_W-1:0] decode_word;
  split_node_t                    node;
  logic        [             1:0] child;

  // a split level carries no index beside its pointer
  // verilator lint_off UNUSEDSIGNAL
  logic                           decode_read;
  logic                           decode_fail;
  // verilator lint_on UNUSEDSIGNAL

  sk_tree_level #(
      .LEVEL(LEVEL),
      .DEPTH(DEPTH),
      .DATA_W(SPLIT_DATA_W),
      .MEM_ID(MEM_ID),
      .LANE(LANE),
      .IMAGE_DEPTH(IMAGE_DEPTH)
  ) u_level (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_line_address(i_line_address),
      .i_line_decode (i_line_decode),
      .i_pointer     (i_pointer),
      .i_row         (i_pointer.address[ROW_BITS-1:0]),
      .i_next_lookup (i_next_lookup),
      .i_next_level  (i_next_level),
      .i_error       (i_error),
      .o_decode_read (decode_read),
      .o_decode_fail (decode_fail),
      .o_decode_word (decode_word),
      .i_child       (node.child[child]),
      .o_pointer     (o_pointer),
      .o_next_pointer(o_next_pointer),
      .o_error       (o_error),
      .i_mnt_cmd     (i_mnt_cmd),
      .o_mnt_status  (o_mnt_status),
      .o_report      (o_report),
      .o_init_done   (o_init_done)
  );

  assign node = split_node_t'(decode_word);

  // field compare
  logic [ADDR_W-1:0] value;
  logic [       2:0] below;

  always_comb begin
    case (node.field)
      FIELD_SRC_ADDR: value = i_line_decode.key.src_addr;
      FIELD_DST_ADDR: value = i_line_decode.key.dst_addr;
      FIELD_SRC_PORT: value = ADDR_W'(i_line_decode.key.src_port);
      FIELD_DST_PORT: value = ADDR_W'(i_line_decode.key.dst_port);
      FIELD_PROTOCOL: value = ADDR_W'(i_line_decode.key.protocol);
      default:        value = '0;
    endcase
  end

  for (genvar edge_index = 0; edge_index < 3; edge_index++) begin : g_compare
    assign below[edge_index] = value <= node.threshold[edge_index];
  end

  // thresholds need not ascend, so the first edge at or above the value wins
  always_comb begin
    if (below[0]) child = 2'd0;
    else if (below[1]) child = 2'd1;
    else if (below[2]) child = 2'd2;
    else child = 2'd3;
  end

  if (LEVEL < LEVEL_SPLIT0 || LEVEL > LEVEL_SPLIT5) begin : g_level_check
    $error("split level built for level code %0d", LEVEL);
  end

endmodule
