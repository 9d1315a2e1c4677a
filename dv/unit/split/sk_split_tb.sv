module sk_split_tb
  import sk_pkg::*;
#(
    parameter int LEVEL_INDEX = 0,
    parameter int DEPTH       = 32,
    parameter int MEM_ID      = 2
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_key_valid,
    input  logic                           i_bad_key,
    input  logic                           i_next_key_valid,
    input  logic                           i_next_bad_key,
    input  logic [              KEY_W-1:0] i_key,
    input  logic [   $bits(pointer_t)-1:0] i_pointer,
    input  logic [   $bits(pointer_t)-1:0] i_next_pointer,
    input  logic                           i_error,
    output logic [   $bits(pointer_t)-1:0] o_pointer,
    output logic                           o_error,
    input  logic [   $bits(mnt_cmd_t)-1:0] i_mnt_cmd,
    output logic [$bits(mnt_status_t)-1:0] o_mnt_status,
    output logic [                    0:0] o_report_valid,
    output logic [                    0:0] o_report_uncorrectable,
    output logic [           MEM_ID_W-1:0] o_report_mem_id,
    output logic [              ROW_W-1:0] o_report_row,
    output logic                           o_init_done
);

  // key line at the address stage and two stages on
  line_t line_address;
  line_t line_read_r;
  line_t line_decode_r;

  always_comb begin
    line_address = '0;
    line_address.valid = i_key_valid;
    line_address.bad_key = i_bad_key;
    line_address.key = key_t'(i_key);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_read_r   <= '0;
      line_decode_r <= '0;
    end else begin
      line_read_r   <= line_address;
      line_decode_r <= line_read_r;
    end
  end

  mnt_status_t mnt_status;
  ecc_report_t report;
  pointer_t    pointer;
  pointer_t    next_pointer;

  assign next_pointer = pointer_t'(i_next_pointer);

  sk_split #(
      .LEVEL (level_e'(int'(LEVEL_SPLIT0) + LEVEL_INDEX)),
      .DEPTH (DEPTH),
      .MEM_ID(MEM_ID_W'(MEM_ID))
  ) u_split (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_line_address(line_address),
      .i_line_decode (line_decode_r),
      .i_pointer     (pointer_t'(i_pointer)),
      .i_next_lookup (i_next_key_valid && !i_next_bad_key),
      .i_next_level  (next_pointer.level),
      .i_error       (i_error),
      .o_pointer     (pointer),
      .o_next_pointer(),
      .o_error       (o_error),
      .i_mnt_cmd     (mnt_cmd_t'(i_mnt_cmd)),
      .o_mnt_status  (mnt_status),
      .o_report      (report),
      .o_init_done   (o_init_done)
  );

  assign o_pointer = pointer;
  assign o_mnt_status = mnt_status;
  assign o_report_valid[0] = report.valid;
  assign o_report_uncorrectable[0] = report.uncorrectable;
  assign o_report_mem_id = report.mem_id;
  assign o_report_row = report.row;

endmodule
