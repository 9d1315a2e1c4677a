module sk_split_tb
  import sk_pkg::*;
#(
    parameter int LEVEL_INDEX = 0,
    parameter int DEPTH       = 32,
    parameter int MEM_ID      = 2
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_key_valid,
    input  logic                        i_bad_key,
    input  logic                        i_next_key_valid,
    input  logic                        i_next_bad_key,
    input  logic [           KEY_W-1:0] i_key,
    input  logic [$bits(pointer_t)-1:0] i_pointer,
    input  logic [$bits(pointer_t)-1:0] i_next_pointer,
    input  logic                        i_error,
    output logic [$bits(pointer_t)-1:0] o_pointer,
    output logic                        o_error,
    input  logic [                 0:0] i_mnt_valid,
    input  logic [                 0:0] i_mnt_write,
    input  logic [           ROW_W-1:0] i_mnt_row,
    input  logic [    SPLIT_DATA_W-1:0] i_mnt_data,
    output logic [                 0:0] o_mnt_ready,
    output logic [                 0:0] o_mnt_rvalid,
    output logic [                 0:0] o_mnt_rcorrected,
    output logic [                 0:0] o_mnt_runcorrectable,
    output logic [    SPLIT_DATA_W-1:0] o_mnt_rdata,
    input  logic [                 0:0] i_inj_valid,
    input  logic [                 0:0] i_inj_two,
    input  logic [       INJ_POS_W-1:0] i_inj_pos0,
    input  logic [       INJ_POS_W-1:0] i_inj_pos1,
    output logic [                 0:0] o_inj_taken,
    output logic [                 0:0] o_report_valid,
    output logic [                 0:0] o_report_uncorrectable,
    output logic [        MEM_ID_W-1:0] o_report_mem_id,
    output logic [           ROW_W-1:0] o_report_row,
    output logic                        o_init_done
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

  mnt_req_t    mnt_req;
  mnt_rsp_t    mnt_rsp;
  inj_t        inj;
  ecc_report_t report;
  pointer_t    pointer;
  pointer_t    next_pointer;

  assign next_pointer = pointer_t'(i_next_pointer);

  always_comb begin
    mnt_req = '0;
    mnt_req.valid = i_mnt_valid[0];
    mnt_req.write = i_mnt_write[0];
    mnt_req.row = i_mnt_row;
    mnt_req.data[SPLIT_DATA_W-1:0] = i_mnt_data;
    inj.valid = i_inj_valid[0];
    inj.two = i_inj_two[0];
    inj.pos0 = i_inj_pos0;
    inj.pos1 = i_inj_pos1;
  end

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
      .i_mnt_req     (mnt_req),
      .o_mnt_rsp     (mnt_rsp),
      .i_inj         (inj),
      .o_inj_taken   (o_inj_taken[0]),
      .o_report      (report),
      .o_init_done   (o_init_done)
  );

  assign o_pointer = pointer;
  assign o_mnt_ready[0] = mnt_rsp.ready;
  assign o_mnt_rvalid[0] = mnt_rsp.rvalid;
  assign o_mnt_rcorrected[0] = mnt_rsp.rcorrected[0];
  assign o_mnt_runcorrectable[0] = mnt_rsp.runcorrectable[0];
  assign o_mnt_rdata = mnt_rsp.rdata[SPLIT_DATA_W-1:0];
  assign o_report_valid[0] = report.valid;
  assign o_report_uncorrectable[0] = report.uncorrectable;
  assign o_report_mem_id = report.mem_id;
  assign o_report_row = report.row;

endmodule
