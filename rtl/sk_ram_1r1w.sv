module sk_ram_1r1w #(
    parameter  int DEPTH  = 1024,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata
);

  // a read of the row written in the same cycle returns the old data, and
  // o_rdata holds the last read until the next read

  if (sk_pkg::ram_in_flops(DEPTH, WIDTH)) begin : g_flops

    logic [WIDTH-1:0] row_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we) row_r[i_waddr] <= i_wdata;
      if (i_re) rdata_r <= row_r[i_raddr];
    end

    assign o_rdata = rdata_r;

  end else begin : g_tiles

    localparam int SHAPE = sk_pkg::ram_shape(DEPTH, WIDTH, sk_pkg::RAM_1R1W);
    localparam int TILE_DEPTH = sk_pkg::RAM_SHAPE[SHAPE].depth;
    localparam int TILE_WIDTH = sk_pkg::RAM_SHAPE[SHAPE].width;
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int TILE_ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int TILE_COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_BITS = TILE_COLS * TILE_WIDTH;
    localparam int SELECT_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;

    logic [TILE_ADDR_W-1:0] tile_raddr;
    logic [TILE_ADDR_W-1:0] tile_waddr;
    logic [SELECT_W-1:0] read_select;
    logic [SELECT_W-1:0] write_select;
    logic [ROW_BITS-1:0] wdata_wide;
    logic [ROW_BITS-1:0] row_rdata[TILE_ROWS];
    logic [TILE_ROWS-1:0] row_read;

    assign tile_raddr = TILE_ADDR_W'(i_raddr);
    assign tile_waddr = TILE_ADDR_W'(i_waddr);
    assign wdata_wide = ROW_BITS'(i_wdata);

    if (TILE_ROWS > 1) begin : g_select
      assign read_select  = SELECT_W'(i_raddr >> TILE_ADDR_W);
      assign write_select = SELECT_W'(i_waddr >> TILE_ADDR_W);
    end else begin : g_no_select
      assign read_select  = '0;
      assign write_select = '0;
    end

    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      logic tile_we;

      assign row_read[row] = i_re && (read_select == SELECT_W'(row));
      assign tile_we = i_we && (write_select == SELECT_W'(row));

      for (genvar col = 0; col < TILE_COLS; col++) begin : g_col
        sk_ram_macro_1r1w #(
            .DEPTH(TILE_DEPTH),
            .WIDTH(TILE_WIDTH)
        ) u_tile (
            .i_clk  (i_clk),
            .i_re   (row_read[row]),
            .i_raddr(tile_raddr),
            .o_rdata(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
            .i_we   (tile_we),
            .i_waddr(tile_waddr),
            .i_wdata(wdata_wide[col*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // read mux on a registered one-hot row select, so no decode sits behind the macros
    if (TILE_ROWS > 1) begin : g_mux
      logic [TILE_ROWS-1:0] row_read_r;

      always_ff @(posedge i_clk) begin
        if (i_re) row_read_r <= row_read;
      end

      always_comb begin
        logic [ROW_BITS-1:0] rdata_wide;
        rdata_wide = '0;
        for (int row = 0; row < TILE_ROWS; row++) begin
          rdata_wide |= row_rdata[row] & {ROW_BITS{row_read_r[row]}};
        end
        o_rdata = rdata_wide[WIDTH-1:0];
      end
    end else begin : g_no_mux
      assign o_rdata = row_rdata[0][WIDTH-1:0];
    end

  end

`ifndef SYNTHESIS
  a_raddr_range :
  assert property (@(posedge i_clk) i_re |-> 32'(i_raddr) < DEPTH)
  else $error("read address %0d past depth %0d", i_raddr, DEPTH);

  a_waddr_range :
  assert property (@(posedge i_clk) i_we |-> 32'(i_waddr) < DEPTH)
  else $error("write address %0d past depth %0d", i_waddr, DEPTH);
`endif

endmodule
