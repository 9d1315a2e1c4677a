module sk_leaf_tb
  import sk_pkg::*;
#(
    parameter int LEAF_SIZE   = 8,
    parameter int DEPTH       = 16,
    parameter int MEM_ID_BASE = 8
) (
    input  logic                                                     i_clk,
    input  logic                                                     i_rst_n,
    input  logic                                                     i_key_valid,
    input  logic                                                     i_bad_key,
    input  logic                                                     i_next_key_valid,
    input  logic                                                     i_next_bad_key,
    input  logic [               KEY_W-1:0]                          i_key,
    input  logic [    $bits(pointer_t)-1:0]                          i_pointer,
    input  logic [    $bits(pointer_t)-1:0]                          i_next_pointer,
    input  logic                                                     i_error,
    output logic [$bits(tree_result_t)-1:0]                          o_result,
    input  logic [    $bits(mnt_cmd_t)-1:0]                          i_mnt_cmd,
    output logic [           LEAF_SIZE-1:0][$bits(mnt_status_t)-1:0] o_mnt_status,
    output logic [           LEAF_SIZE-1:0]                          o_report_valid,
    output logic [           LEAF_SIZE-1:0]                          o_report_uncorrectable,
    output logic [           LEAF_SIZE-1:0][           MEM_ID_W-1:0] o_report_mem_id,
    output logic [           LEAF_SIZE-1:0][              ROW_W-1:0] o_report_row,
    output logic                                                     o_init_done
);

  // key line at the address stage and two stages on
  line_t line_address;
  line_t line_read_r;
  line_t line_match_r;

  pointer_t next_pointer;

  assign next_pointer = pointer_t'(i_next_pointer);

  always_comb begin
    line_address = '0;
    line_address.valid = i_key_valid;
    line_address.bad_key = i_bad_key;
    line_address.key = key_t'(i_key);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_read_r  <= '0;
      line_match_r <= '0;
    end else begin
      line_read_r  <= line_address;
      line_match_r <= line_read_r;
    end
  end

  mnt_status_t  mnt_status[LEAF_SIZE];
  ecc_report_t  report    [LEAF_SIZE];
  tree_result_t result;

  for (genvar column = 0; column < LEAF_SIZE; column++) begin : g_column
    assign o_mnt_status[column] = mnt_status[column];
    assign o_report_valid[column] = report[column].valid;
    assign o_report_uncorrectable[column] = report[column].uncorrectable;
    assign o_report_mem_id[column] = report[column].mem_id;
    assign o_report_row[column] = report[column].row;
  end

  sk_leaf #(
      .LEAF_SIZE  (LEAF_SIZE),
      .DEPTH      (DEPTH),
      .MEM_ID_BASE(MEM_ID_W'(MEM_ID_BASE))
  ) u_leaf (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_line_address(line_address),
      .i_line_match  (line_match_r),
      .i_pointer     (pointer_t'(i_pointer)),
      .i_next_lookup (i_next_key_valid && !i_next_bad_key),
      .i_next_level  (next_pointer.level),
      .i_error       (i_error),
      .o_result      (result),
      .i_mnt_cmd     (mnt_cmd_t'(i_mnt_cmd)),
      .o_mnt_status  (mnt_status),
      .o_report      (report),
      .o_init_done   (o_init_done)
  );

  assign o_result = result;

endmodule
