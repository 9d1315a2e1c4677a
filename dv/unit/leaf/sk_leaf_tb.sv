module sk_leaf_tb
  import sk_pkg::*;
#(
    parameter int LEAF_SIZE   = 8,
    parameter int DEPTH       = 16,
    parameter int MEM_ID_BASE = 8
) (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic                                             i_key_valid,
    input  logic                                             i_bad_key,
    input  logic                                             i_next_key_valid,
    input  logic                                             i_next_bad_key,
    input  logic [               KEY_W-1:0]                  i_key,
    input  logic [    $bits(pointer_t)-1:0]                  i_pointer,
    input  logic [    $bits(pointer_t)-1:0]                  i_next_pointer,
    input  logic                                             i_error,
    output logic [$bits(tree_result_t)-1:0]                  o_result,
    input  logic [           LEAF_SIZE-1:0]                  i_mnt_valid,
    input  logic [           LEAF_SIZE-1:0]                  i_mnt_write,
    input  logic [           LEAF_SIZE-1:0][      ROW_W-1:0] i_mnt_row,
    input  logic [           LEAF_SIZE-1:0][LEAF_DATA_W-1:0] i_mnt_data,
    output logic [           LEAF_SIZE-1:0]                  o_mnt_ready,
    output logic [           LEAF_SIZE-1:0]                  o_mnt_rvalid,
    output logic [           LEAF_SIZE-1:0]                  o_mnt_rcorrected,
    output logic [           LEAF_SIZE-1:0]                  o_mnt_runcorrectable,
    output logic [           LEAF_SIZE-1:0][LEAF_DATA_W-1:0] o_mnt_rdata,
    input  logic [           LEAF_SIZE-1:0]                  i_inj_valid,
    input  logic [           LEAF_SIZE-1:0]                  i_inj_two,
    input  logic [           LEAF_SIZE-1:0][  INJ_POS_W-1:0] i_inj_pos0,
    input  logic [           LEAF_SIZE-1:0][  INJ_POS_W-1:0] i_inj_pos1,
    output logic [           LEAF_SIZE-1:0]                  o_inj_taken,
    output logic [           LEAF_SIZE-1:0]                  o_report_valid,
    output logic [           LEAF_SIZE-1:0]                  o_report_uncorrectable,
    output logic [           LEAF_SIZE-1:0][   MEM_ID_W-1:0] o_report_mem_id,
    output logic [           LEAF_SIZE-1:0][      ROW_W-1:0] o_report_row,
    output logic                                             o_init_done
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

  mnt_req_t     mnt_req  [LEAF_SIZE];
  mnt_rsp_t     mnt_rsp  [LEAF_SIZE];
  inj_t         inj      [LEAF_SIZE];
  logic         inj_taken[LEAF_SIZE];
  ecc_report_t  report   [LEAF_SIZE];
  tree_result_t result;

  for (genvar column = 0; column < LEAF_SIZE; column++) begin : g_column
    always_comb begin
      mnt_req[column] = '0;
      mnt_req[column].valid = i_mnt_valid[column];
      mnt_req[column].write = i_mnt_write[column];
      mnt_req[column].row = i_mnt_row[column];
      mnt_req[column].data[LEAF_DATA_W-1:0] = i_mnt_data[column];
      inj[column].valid = i_inj_valid[column];
      inj[column].two = i_inj_two[column];
      inj[column].pos0 = i_inj_pos0[column];
      inj[column].pos1 = i_inj_pos1[column];
    end

    assign o_mnt_ready[column] = mnt_rsp[column].ready;
    assign o_mnt_rvalid[column] = mnt_rsp[column].rvalid;
    assign o_mnt_rcorrected[column] = mnt_rsp[column].rcorrected[0];
    assign o_mnt_runcorrectable[column] = mnt_rsp[column].runcorrectable[0];
    assign o_mnt_rdata[column] = mnt_rsp[column].rdata[LEAF_DATA_W-1:0];
    assign o_inj_taken[column] = inj_taken[column];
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
      .i_mnt_req     (mnt_req),
      .o_mnt_rsp     (mnt_rsp),
      .i_inj         (inj),
      .o_inj_taken   (inj_taken),
      .o_report      (report),
      .o_init_done   (o_init_done)
  );

  assign o_result = result;

endmodule
