module sk_ram_1r1w #(
    parameter  int DEPTH       = 1024,
    parameter  int WIDTH       = 32,
    localparam int TILE_ROWS   = sk_pkg::ram_tile_rows(DEPTH, WIDTH, sk_pkg::RAM_1R1W),
    localparam int GROUPS      = sk_pkg::ram_groups(DEPTH, WIDTH, sk_pkg::RAM_1R1W),
    localparam int TILE_ADDR_W = sk_pkg::ram_tile_addr_w(DEPTH, WIDTH, sk_pkg::RAM_1R1W)
) (
    input  logic                               i_clk,
    input  logic [GROUPS-1:0]                  i_re,
    input  logic [GROUPS-1:0][TILE_ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0]                  o_rdata,
    input  logic [GROUPS-1:0]                  i_we,
    input  logic [GROUPS-1:0][TILE_ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0]                  i_wdata
);

  // a read of the row written in the same cycle returns the old data, and
  // o_rdata holds the last read until the next read

  // Every control group of a tile row has its own read enable, write enable
  // and tile addresses, so that each can leave a flop of its own near its
  // tiles. The groups of one row must carry the same values, and at most one
  // row may be read and one written, at the rows that the caller's addresses
  // name. The caller checks that, because only the caller knows when it is
  // out of reset.
  localparam int ROW_GROUPS = GROUPS / TILE_ROWS;

  if (sk_pkg::ram_in_flops(DEPTH, WIDTH)) begin : g_flops

    logic [WIDTH-1:0] row_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    always_ff @(posedge i_clk) begin
      if (i_we[0]) row_r[i_waddr[0]] <= i_wdata;
      if (i_re[0]) rdata_r <= row_r[i_raddr[0]];
    end

    assign o_rdata = rdata_r;

  end else begin : g_tiles

    localparam int SHAPE = sk_pkg::ram_shape(DEPTH, WIDTH, sk_pkg::RAM_1R1W);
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

        sk_ram_macro_1r1w #(
            .DEPTH(TILE_DEPTH),
            .WIDTH(TILE_WIDTH)
        ) u_tile (
            .i_clk  (i_clk),
            .i_re   (i_re[GROUP]),
            .i_raddr(i_raddr[GROUP]),
            .o_rdata(row_rdata[row][col*TILE_WIDTH+:TILE_WIDTH]),
            .i_we   (i_we[GROUP]),
            .i_waddr(i_waddr[GROUP]),
            .i_wdata(wdata_wide[col*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    // tile row read in this cycle
    logic [TILE_ROWS-1:0] row_read;

    for (genvar row = 0; row < TILE_ROWS; row++) begin : g_read
      assign row_read[row] = i_re[row*ROW_GROUPS];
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
  // the read and written rows and their full addresses
  logic [TILE_ROWS-1:0] read_rows;
  logic [TILE_ROWS-1:0] write_rows;
  logic [31:0] read_addr;
  logic [31:0] write_addr;

  always_comb begin
    read_addr  = '0;
    write_addr = '0;
    for (int row = 0; row < TILE_ROWS; row++) begin
      read_rows[row]  = i_re[row*ROW_GROUPS];
      write_rows[row] = i_we[row*ROW_GROUPS];
      if (read_rows[row]) read_addr = row * (2 ** TILE_ADDR_W) + 32'(i_raddr[row*ROW_GROUPS]);
      if (write_rows[row]) write_addr = row * (2 ** TILE_ADDR_W) + 32'(i_waddr[row*ROW_GROUPS]);
    end
  end

  a_raddr_range :
  assert property (@(posedge i_clk) |read_rows |-> read_addr < DEPTH)
  else $error("read address %0d past depth %0d", read_addr, DEPTH);

  a_waddr_range :
  assert property (@(posedge i_clk) |write_rows |-> write_addr < DEPTH)
  else $error("write address %0d past depth %0d", write_addr, DEPTH);
`endif

endmodule
