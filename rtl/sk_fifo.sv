module sk_fifo #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 4,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_push,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_full,
    input  logic               i_pop,
    output logic [  WIDTH-1:0] o_data,
    output logic               o_empty,
    output logic [COUNT_W-1:0] o_count
);

  localparam int PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  logic [WIDTH-1:0] slot_r[DEPTH];
  logic [PTR_W-1:0] write_ptr_r;
  logic [PTR_W-1:0] write_ptr_nxt;
  logic [PTR_W-1:0] read_ptr_r;
  logic [PTR_W-1:0] read_ptr_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic push;
  logic pop;

  // a push while full or a pop while empty is refused
  assign push = i_push && !o_full;
  assign pop  = i_pop && !o_empty;

  always_comb begin
    write_ptr_nxt = write_ptr_r;
    read_ptr_nxt  = read_ptr_r;
    count_nxt     = count_r;
    if (push) write_ptr_nxt = (write_ptr_r == LAST_SLOT) ? '0 : write_ptr_r + 1'b1;
    if (pop) read_ptr_nxt = (read_ptr_r == LAST_SLOT) ? '0 : read_ptr_r + 1'b1;
    if (push && !pop) count_nxt = count_r + 1'b1;
    else if (pop && !push) count_nxt = count_r - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
      count_r     <= '0;
    end else begin
      write_ptr_r <= write_ptr_nxt;
      read_ptr_r  <= read_ptr_nxt;
      count_r     <= count_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push) slot_r[write_ptr_r] <= i_data;
  end

  // and-or read mux, so a depth that is no power of two reads no slot past the end
  always_comb begin
    o_data = '0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      o_data |= slot_r[slot] & {WIDTH{read_ptr_r == PTR_W'(slot)}};
    end
  end

  assign o_full  = (count_r == FULL_COUNT);
  assign o_empty = (count_r == '0);
  assign o_count = count_r;

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push |-> !o_full)
  else $error("push while full");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !o_empty)
  else $error("pop while empty");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL_COUNT);
`endif

endmodule
