module sk_ram_1rw #(
    parameter  int DEPTH     = 1024,
    parameter  int WIDTH     = 32,
    localparam int ADDR_W    = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int TILE_ROWS = sk_pkg::ram_tile_rows(DEPTH, WIDTH)
) (
    input  logic                 i_clk,
    input  logic                 i_en,
    input  logic [TILE_ROWS-1:0] i_row_enable,
    input  logic                 i_we,
    input  logic [   ADDR_W-1:0] i_addr,
    input  logic [    WIDTH-1:0] i_wdata,
    output logic [    WIDTH-1:0] o_rdata
);

  // o_rdata holds the last read until the next read, in flops and in tiles alike

  // The caller gives the tile row enables already decoded, so that they can
  // leave flops. They must match i_en and the upper address bits, which the
  // caller checks, because only the caller knows when it is out of reset.

  if (sk_pkg::ram_in_flops(DEPTH, WIDTH)) begin : g_flops

    logic [WIDTH-1:0] row_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) row_r[i_addr] <= i_wdata;
      if (i_en && !i_we) rdata_r <= row_r[i_addr];
    end

    assign o_rdata = rdata_r;

    logic unused_row_enable;
    assign unused_row_enable = ^i_row_enable;

  end else begin : g_tiles

    localparam int SHAPE = sk_pkg::ram_shape(DEPTH, WIDTH, sk_pkg::RAM_1RW);
    localparam int TILE_DEPTH = sk_pkg::RAM_SHAPE[SHAPE].depth;
    localparam int TILE_WIDTH = sk_pkg::RAM_SHAPE[SHAPE].width;
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int TILE_COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_BITS = TILE_COLS * TILE_WIDTH;

    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [ROW_BITS-1:0] wdata_wide;
    logic [ROW_BITS-1:0] row_rdata[TILE_ROWS];
    logic [TILE_ROWS-1:0] row_enable;

    assign tile_addr  = TILE_ADDR_W'(i_addr);
    assign wdata_wide = ROW_BITS'(i_wdata);
    assign row_enable = i_row_enable;

    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      for (genvar col = 0; col < TILE_COLS; col++) begin : g_col
        sk_ram_macro_1rw #(
            .DEPTH(TILE_DEPTH),
            .WIDTH(TILE_WIDTH)
        ) u_tile (
            .i_clk  (i_clk),
            .i_en   (row_enable[row]),
            .i_we   (i_we),
            .i_addr (tile_addr),
            .i_wdata(wdata_wide[col*TILE_WIDTH+:TILE_WIDTH]),
            .o_rdata(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // read mux on a registered one-hot row select, so no decode sits behind the macros
    if (TILE_ROWS > 1) begin : g_mux
      logic [TILE_ROWS-1:0] row_read_r;

      always_ff @(posedge i_clk) begin
        if (i_en && !i_we) row_read_r <= row_enable;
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
  a_addr_range :
  assert property (@(posedge i_clk) i_en |-> 32'(i_addr) < DEPTH)
  else $error("address %0d past depth %0d", i_addr, DEPTH);
`endif

endmodule
