module sk_tree_mem
  import sk_pkg::*;
#(
    parameter  int                  DEPTH       = 1024,
    parameter  int                  DATA_W      = 64,
    parameter  logic [MEM_ID_W-1:0] MEM_ID      = '0,
    parameter  int                  LANE        = 0,
    parameter  int                  IMAGE_DEPTH = 1,
    localparam int                  ROW_BITS    = $clog2(DEPTH)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    output logic                       o_init_done,
    input  logic                       i_key_re,
    input  logic                       i_key_re_next,
    input  logic        [ROW_BITS-1:0] i_key_row,
    output logic        [  DATA_W-1:0] o_key_rdata,
    output logic                       o_key_uncorrectable,
    input  mnt_cmd_t                   i_mnt_cmd,
    output mnt_status_t                o_mnt_status,
    output ecc_report_t                o_report
);

  logic [DATA_W-1:0] key_rdata;
  logic              key_corrected;
  logic              key_uncorrectable;

  sk_ecc_mem #(
      .DEPTH(DEPTH),
      .DATA_W(DATA_W),
      .WORDS(1),
      .MEM_ID(MEM_ID),
      .LANE(LANE),
      .IMAGE_DEPTH(IMAGE_DEPTH)
  ) u_mem (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_init_done        (o_init_done),
      .i_key_re           (i_key_re),
      .i_key_re_next      (i_key_re_next),
      .i_key_row          (i_key_row),
      .o_key_rdata        (key_rdata),
      .o_key_corrected    (key_corrected),
      .o_key_uncorrectable(key_uncorrectable),
      .i_mnt_cmd          (i_mnt_cmd),
      .o_mnt_status       (o_mnt_status)
  );

  // key read status
  logic                       read_r;
  logic        [ROW_BITS-1:0] row_r;
  ecc_report_t                report_r;
  ecc_report_t                report_nxt;

  assign o_key_rdata = key_rdata;
  assign o_key_uncorrectable = read_r && key_uncorrectable;

  always_comb begin
    report_nxt = '0;
    report_nxt.valid = read_r && (key_corrected || key_uncorrectable);
    report_nxt.uncorrectable = key_uncorrectable;
    report_nxt.mem_id = MEM_ID;
    report_nxt.row = ROW_W'(row_r);
    if (!report_nxt.valid) report_nxt = '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r   <= 1'b0;
      report_r <= '0;
    end else begin
      read_r   <= i_key_re;
      report_r <= report_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_key_re) row_r <= i_key_row;
  end

  assign o_report = report_r;

  if (DEPTH != (1 << ROW_BITS)) begin : g_depth_check
    $error("memory depth %0d is not a power of two", DEPTH);
  end

  if (DATA_W > MAX_ROW_DATA_W) begin : g_width_check
    $error("data width %0d exceeds the maintenance port", DATA_W);
  end

`ifndef SYNTHESIS
  a_report_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_report.valid |-> $past(
      read_r
  ));

  a_mnt_row_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mnt_cmd.valid && i_mnt_cmd.mem_id == MEM_ID |-> 32'(i_mnt_cmd.row) < DEPTH);
`endif

endmodule
