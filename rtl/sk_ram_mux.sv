module sk_ram_mux #(
    parameter int TILE_ROWS = 2,
    parameter int ROW_BITS  = 64,
    parameter int WIDTH     = 64
) (
    // a single tile row needs no select
    // verilator lint_off UNUSEDSIGNAL
    input  logic                 i_clk,
    input  logic [TILE_ROWS-1:0] i_row_read,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [ ROW_BITS-1:0] i_row_rdata[TILE_ROWS],
    output logic [    WIDTH-1:0] o_rdata
);

  // read mux on a registered one-hot row select, so no decode sits behind the macros
  if (TILE_ROWS > 1) begin : g_mux
    logic [TILE_ROWS-1:0] row_read_r;

    always_ff @(posedge i_clk) begin
      if (|i_row_read) row_read_r <= i_row_read;
    end

    always_comb begin
      logic [ROW_BITS-1:0] rdata_wide;
      rdata_wide = '0;
      for (int row = 0; row < TILE_ROWS; row++) begin
        rdata_wide |= i_row_rdata[row] & {ROW_BITS{row_read_r[row]}};
      end
      o_rdata = rdata_wide[WIDTH-1:0];
    end
  end else begin : g_no_mux
    assign o_rdata = i_row_rdata[0][WIDTH-1:0];
  end

  if (WIDTH > ROW_BITS) begin : g_width_check
    $error("read data of %0d bits from tile rows of %0d", WIDTH, ROW_BITS);
  end

endmodule
