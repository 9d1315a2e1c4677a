module sk_ram_1rw #(
    parameter  int DEPTH  = 1024,
    parameter  int WIDTH  = 32,
    localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  // o_rdata holds the last read until the next read, in flops and in tiles alike

  // tiling rule: up to FLOP_MAX_BITS in flops, else the fakeram7 shape with
  // the fewest tiles and, among those, the fewest macro bits
  localparam int FLOP_MAX_BITS = 4096;
  localparam int SHAPES = 6;
  localparam int SHAPE_DEPTH[SHAPES] = '{2048, 256, 64, 256, 256, 128};
  localparam int SHAPE_WIDTH[SHAPES] = '{39, 256, 256, 32, 34, 64};

  function automatic int pick_shape();
    longint best_tiles;
    longint best_bits;
    int best;
    best = 0;
    best_tiles = 0;
    best_bits = 0;
    for (int shape = 0; shape < SHAPES; shape++) begin
      int rows;
      int cols;
      longint tiles;
      longint bits;
      rows  = (DEPTH + SHAPE_DEPTH[shape] - 1) / SHAPE_DEPTH[shape];
      cols  = (WIDTH + SHAPE_WIDTH[shape] - 1) / SHAPE_WIDTH[shape];
      tiles = longint'(rows) * longint'(cols);
      bits  = tiles * longint'(SHAPE_DEPTH[shape] * SHAPE_WIDTH[shape]);
      if (shape == 0 || tiles < best_tiles || (tiles == best_tiles && bits < best_bits)) begin
        best = shape;
        best_tiles = tiles;
        best_bits = bits;
      end
    end
    return best;
  endfunction

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops

    logic [WIDTH-1:0] row_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) row_r[i_addr] <= i_wdata;
      if (i_en && !i_we) rdata_r <= row_r[i_addr];
    end

    assign o_rdata = rdata_r;

  end else begin : g_tiles

    localparam int SHAPE = pick_shape();
    localparam int TILE_DEPTH = SHAPE_DEPTH[SHAPE];
    localparam int TILE_WIDTH = SHAPE_WIDTH[SHAPE];
    localparam int TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int TILE_ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int TILE_COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_BITS = TILE_COLS * TILE_WIDTH;
    localparam int SELECT_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;

    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [SELECT_W-1:0] select;
    logic [ROW_BITS-1:0] wdata_wide;
    logic [ROW_BITS-1:0] row_rdata[TILE_ROWS];
    logic [TILE_ROWS-1:0] row_enable;

    assign tile_addr  = TILE_ADDR_W'(i_addr);
    assign wdata_wide = ROW_BITS'(i_wdata);

    if (TILE_ROWS > 1) begin : g_select
      assign select = SELECT_W'(i_addr >> TILE_ADDR_W);
    end else begin : g_no_select
      assign select = '0;
    end

    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      assign row_enable[row] = i_en && (select == SELECT_W'(row));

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
