module sk_fakeregfile_model #(
    parameter  int DEPTH  = 128,
    parameter  int WIDTH  = 64,
    localparam int ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              wclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[DEPTH];

  // a set mask bit writes its data bit, and a read in the write cycle sees the old row
  always_ff @(posedge wclk) begin
    if (wen_in) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
  end

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule
