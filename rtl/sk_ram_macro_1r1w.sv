module sk_ram_macro_1r1w #(
    parameter  int DEPTH  = 128,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              i_clk,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata
);

  // rows are always written whole
  localparam logic [WIDTH-1:0] WRITE_MASK = '1;

  if (DEPTH == 128 && WIDTH == 64) begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_re),
        .raddr_in (i_raddr),
        .rdata_out(o_rdata),
        .wen_in   (i_we),
        .waddr_in (i_waddr),
        .wdata_in (i_wdata),
        .wmask_in (WRITE_MASK)
    );
  end else if (DEPTH == 64 && WIDTH == 64) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_re),
        .raddr_in (i_raddr),
        .rdata_out(o_rdata),
        .wen_in   (i_we),
        .waddr_in (i_waddr),
        .wdata_in (i_wdata),
        .wmask_in (WRITE_MASK)
    );
  end else if (DEPTH == 32 && WIDTH == 46) begin : g_32x46
    fakeregfile_32x46 u_macro (
        .rclk     (i_clk),
        .wclk     (i_clk),
        .ren_in   (i_re),
        .raddr_in (i_raddr),
        .rdata_out(o_rdata),
        .wen_in   (i_we),
        .waddr_in (i_waddr),
        .wdata_in (i_wdata),
        .wmask_in (WRITE_MASK)
    );
  end else begin : g_no_macro
    $error("no fakeregfile macro of %0d x %0d", DEPTH, WIDTH);
  end

endmodule
