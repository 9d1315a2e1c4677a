module sk_ram_1rw #(
    parameter  int DEPTH       = 1024,
    parameter  int WIDTH       = 32,
    localparam int TILE_ROWS   = sk_pkg::ram_tile_rows(DEPTH, WIDTH),
    localparam int GROUPS      = sk_pkg::ram_groups(DEPTH, WIDTH),
    localparam int TILE_ADDR_W = sk_pkg::ram_tile_addr_w(DEPTH, WIDTH)
) (
    input  logic                               i_clk,
    input  logic [GROUPS-1:0]                  i_enable,
    input  logic [GROUPS-1:0]                  i_we,
    input  logic [GROUPS-1:0][TILE_ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0]                  i_wdata,
    output logic [ WIDTH-1:0]                  o_rdata
);

  // o_rdata holds the last read until the next read, in flops and in tiles alike

  // Every control group of a tile row has its own enable, write enable and
  // tile address, so that each can leave a flop of its own near its tiles.
  // The groups of one row must carry the same values, and at most one row
  // may be enabled, at the row that the caller's address names. The caller
  // checks that, because only the caller knows when it is out of reset.
  localparam int ROW_GROUPS = GROUPS / TILE_ROWS;

  if (sk_pkg::ram_in_flops(DEPTH, WIDTH)) begin : g_flops

    logic [WIDTH-1:0] row_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_enable[0] && i_we[0]) row_r[i_addr[0]] <= i_wdata;
      if (i_enable[0] && !i_we[0]) rdata_r <= row_r[i_addr[0]];
    end

    assign o_rdata = rdata_r;

  end else begin : g_tiles

    localparam int SHAPE = sk_pkg::ram_shape(DEPTH, WIDTH, sk_pkg::RAM_1RW);
    localparam int TILE_DEPTH = sk_pkg::RAM_SHAPE[SHAPE].depth;
    localparam int TILE_WIDTH = sk_pkg::RAM_SHAPE[SHAPE].width;
    localparam int TILE_COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int ROW_BITS = TILE_COLS * TILE_WIDTH;

    logic [ROW_BITS-1:0] wdata_wide;
    logic [ROW_BITS-1:0] row_rdata  [TILE_ROWS];

    assign wdata_wide = ROW_BITS'(i_wdata);

    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_row
      for (genvar col = 0; col < TILE_COLS; col++) begin : g_col
        localparam int GROUP = row * ROW_GROUPS + col * ROW_GROUPS / TILE_COLS;

        sk_ram_macro_1rw #(
            .DEPTH(TILE_DEPTH),
            .WIDTH(TILE_WIDTH)
        ) u_tile (
            .i_clk  (i_clk),
            .i_en   (i_enable[GROUP]),
            .i_we   (i_we[GROUP]),
            .i_addr (i_addr[GROUP]),
            .i_wdata(wdata_wide[col*TILE_WIDTH+:TILE_WIDTH]),
            .o_rdata(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // tile row read in this cycle
    logic [TILE_ROWS-1:0] row_read;

    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_read
      assign row_read[row] = i_enable[row*ROW_GROUPS] && !i_we[row*ROW_GROUPS];
    end

    sk_ram_mux #(
        .TILE_ROWS(TILE_ROWS),
        .ROW_BITS (ROW_BITS),
        .WIDTH    (WIDTH)
    ) u_mux (
        .i_clk      (i_clk),
        .i_row_read (row_read),
        .i_row_rdata(row_rdata),
        .o_rdata    (o_rdata)
    );

    if (TILE_DEPTH != (1 << TILE_ADDR_W)) begin : g_tile_check
      $error("tile of %0d rows for a %0d-bit tile address", TILE_DEPTH, TILE_ADDR_W);
    end

  end

  if (GROUPS != TILE_ROWS * ROW_GROUPS) begin : g_group_check
    $error("%0d control groups do not divide into %0d tile rows", GROUPS, TILE_ROWS);
  end

`ifndef SYNTHESIS
  // the enabled row and its full address
  logic [TILE_ROWS-1:0] row_enable;
  logic [31:0] enabled_addr;

  always_comb begin
    enabled_addr = '0;
    for (int row = 0; row < TILE_ROWS; row++) begin
      row_enable[row] = i_enable[row*ROW_GROUPS];
      if (row_enable[row]) enabled_addr = row * (2 ** TILE_ADDR_W) + 32'(i_addr[row*ROW_GROUPS]);
    end
  end

  a_addr_range :
  assert property (@(posedge i_clk) |row_enable |-> enabled_addr < DEPTH)
  else $error("address %0d past depth %0d", enabled_addr, DEPTH);
`endif

endmodule
