module sk_tree_level
  import sk_pkg::*;
#(
    parameter  level_e                LEVEL       = LEVEL_CUT0,
    parameter  int                    DEPTH       = 1024,
    parameter  int                    DATA_W      = 64,
    parameter  logic   [MEM_ID_W-1:0] MEM_ID      = '0,
    parameter  int                    LANE        = 0,
    parameter  int                    IMAGE_DEPTH = 1,
    localparam int                    ROW_BITS    = $clog2(DEPTH)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // only the valid and bad-key flags of the key line are read here
    // verilator lint_off UNUSEDSIGNAL
    input  line_t                      i_line_address,
    input  line_t                      i_line_decode,
    // verilator lint_on UNUSEDSIGNAL
    input  pointer_t                   i_pointer,
    input  logic        [ROW_BITS-1:0] i_row,
    input  logic                       i_next_lookup,
    input  level_e                     i_next_level,
    input  logic                       i_error,
    output logic                       o_decode_read,
    output logic                       o_decode_fail,
    output logic        [  DATA_W-1:0] o_decode_word,
    input  pointer_t                   i_child,
    output pointer_t                   o_pointer,
    output pointer_t                   o_next_pointer,
    output logic                       o_error,
    input  mnt_cmd_t                   i_mnt_cmd,
    output mnt_status_t                o_mnt_status,
    output ecc_report_t                o_report,
    output logic                       o_init_done
);

  // address stage
  logic act;

  assign act = i_line_address.valid && !i_line_address.bad_key && (i_pointer.level == LEVEL);

  // read of the next cycle, for the maintenance grant
  logic act_next;

  assign act_next = i_next_lookup && (i_next_level == LEVEL);

  // memory
  logic [DATA_W-1:0] rdata;
  logic              uncorrectable;

  sk_tree_mem #(
      .DEPTH(DEPTH),
      .DATA_W(DATA_W),
      .MEM_ID(MEM_ID),
      .LANE(LANE),
      .IMAGE_DEPTH(IMAGE_DEPTH)
  ) u_mem (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_init_done        (o_init_done),
      .i_key_re           (act),
      .i_key_re_next      (act_next),
      .i_key_row          (i_row),
      .o_key_rdata        (rdata),
      .o_key_uncorrectable(uncorrectable),
      .i_mnt_cmd          (i_mnt_cmd),
      .o_mnt_status       (o_mnt_status),
      .o_report           (o_report)
  );

  // read stage
  logic     act_read_r;
  logic     error_read_r;
  pointer_t pointer_read_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_read_r   <= 1'b0;
      error_read_r <= 1'b0;
    end else begin
      act_read_r   <= act;
      error_read_r <= i_error;
    end
  end

  always_ff @(posedge i_clk) begin
    pointer_read_r <= i_pointer;
  end

  // decode stage
  logic                  act_decode_r;
  logic                  error_decode_r;
  logic                  uncorrectable_decode_r;
  logic     [DATA_W-1:0] word_decode_r;
  pointer_t              pointer_decode_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      act_decode_r           <= 1'b0;
      error_decode_r         <= 1'b0;
      uncorrectable_decode_r <= 1'b0;
    end else begin
      act_decode_r           <= act_read_r;
      error_decode_r         <= error_read_r;
      uncorrectable_decode_r <= uncorrectable;
    end
  end

  always_ff @(posedge i_clk) begin
    if (act_read_r) word_decode_r <= rdata;
    pointer_decode_r <= pointer_read_r;
  end

  assign o_decode_read = act_decode_r;
  assign o_decode_fail = act_decode_r && uncorrectable_decode_r;
  assign o_decode_word = word_decode_r;

  // next pointer
  pointer_t pointer_nxt;
  logic     error_nxt;
  pointer_t pointer_r;
  logic     error_r;

  always_comb begin
    pointer_nxt = pointer_decode_r;
    error_nxt   = error_decode_r;
    if (act_decode_r && uncorrectable_decode_r) begin
      pointer_nxt = '{level: LEVEL_NONE, default: '0};
      error_nxt   = 1'b1;
    end else if (act_decode_r) begin
      pointer_nxt = i_child;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) error_r <= 1'b0;
    else error_r <= error_nxt;
  end

  always_ff @(posedge i_clk) begin
    pointer_r <= pointer_nxt;
  end

  assign o_pointer = pointer_r;
  assign o_next_pointer = pointer_nxt;
  assign o_error = error_r;

`ifndef SYNTHESIS
  a_read_needs_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      act |-> i_line_address.valid && !i_line_address.bad_key);

  a_same_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && act |-> ##2 i_line_decode.valid && !i_line_decode.bad_key);

  a_error_stops_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_error && i_line_address.valid |-> i_pointer.level == LEVEL_NONE);

  a_error_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && i_error |-> ##3 o_error);

  a_pass_through :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_line_address.valid && !act && !i_error |-> ##3 !o_error && o_pointer == $past(
      i_pointer, 3
  ));

  a_uncorrectable_ends_walk :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && act_decode_r && uncorrectable_decode_r |=>
      o_error && o_pointer.level == LEVEL_NONE);

  a_next_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && act_next |=> act);

  a_report_on_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_report.valid |-> act_decode_r);
`endif

endmodule
