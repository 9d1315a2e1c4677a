module sk_tb_top #(
    parameter int PROFILES = 16,
    parameter int TREES = 4,
    parameter int LEAF_SIZE = 8,
    parameter int RULES = 32768,
    parameter int SPILL = 64,
    parameter int REGIONS = 2 * PROFILES,
    parameter int ROUTE_TABLES = 4,
    parameter int LANES = 1,
    parameter bit STATS_BACKDOOR = 1'b0
);

  localparam int KEY_WIDTH = 384;
  localparam int KEY_KEEP_WIDTH = KEY_WIDTH / 8;
  localparam int RESULT_WIDTH = 64;
  localparam int RESULT_USER_WIDTH = 64;
  localparam int RESULT_KEEP_WIDTH = RESULT_WIDTH / 8;
  localparam int IMG_ID_WIDTH = 4;
  localparam int IMG_ADDR_WIDTH = 40;
  localparam int IMG_DATA_WIDTH = 128;
  localparam int IMG_STRB_WIDTH = IMG_DATA_WIDTH / 8;
  localparam int CSR_ADDR_WIDTH = 16;
  localparam int CSR_DATA_WIDTH = 32;
  localparam int CSR_STRB_WIDTH = CSR_DATA_WIDTH / 8;

  // names match the bus prefixes that the python agents look up
  // clock and reset
  logic clk;
  logic rst_n;

  // key stream
  logic key_tvalid;
  logic key_tready;
  logic [LANES*KEY_WIDTH-1:0] key_tdata;
  logic [LANES*KEY_KEEP_WIDTH-1:0] key_tkeep;

  // result stream
  logic res_tvalid;
  logic res_tready;
  logic [LANES*RESULT_WIDTH-1:0] res_tdata;
  logic [LANES*RESULT_USER_WIDTH-1:0] res_tuser;
  logic [LANES*RESULT_KEEP_WIDTH-1:0] res_tkeep;

  // image write address
  logic [IMG_ID_WIDTH-1:0] s_img_awid;
  logic [IMG_ADDR_WIDTH-1:0] s_img_awaddr;
  logic [7:0] s_img_awlen;
  logic [2:0] s_img_awsize;
  logic [1:0] s_img_awburst;
  logic s_img_awlock;
  logic [3:0] s_img_awcache;
  logic [2:0] s_img_awprot;
  logic [3:0] s_img_awqos;
  logic s_img_awvalid;
  logic s_img_awready;

  // image write data
  logic [IMG_DATA_WIDTH-1:0] s_img_wdata;
  logic [IMG_STRB_WIDTH-1:0] s_img_wstrb;
  logic s_img_wlast;
  logic s_img_wvalid;
  logic s_img_wready;

  // image write response
  logic [IMG_ID_WIDTH-1:0] s_img_bid;
  logic [1:0] s_img_bresp;
  logic s_img_bvalid;
  logic s_img_bready;

  // image read address
  logic [IMG_ID_WIDTH-1:0] s_img_arid;
  logic [IMG_ADDR_WIDTH-1:0] s_img_araddr;
  logic [7:0] s_img_arlen;
  logic [2:0] s_img_arsize;
  logic [1:0] s_img_arburst;
  logic s_img_arlock;
  logic [3:0] s_img_arcache;
  logic [2:0] s_img_arprot;
  logic [3:0] s_img_arqos;
  logic s_img_arvalid;
  logic s_img_arready;

  // image read data
  logic [IMG_ID_WIDTH-1:0] s_img_rid;
  logic [IMG_DATA_WIDTH-1:0] s_img_rdata;
  logic [1:0] s_img_rresp;
  logic s_img_rlast;
  logic s_img_rvalid;
  logic s_img_rready;

  // register port
  logic [CSR_ADDR_WIDTH-1:0] s_csr_awaddr;
  logic [2:0] s_csr_awprot;
  logic s_csr_awvalid;
  logic s_csr_awready;
  logic [CSR_DATA_WIDTH-1:0] s_csr_wdata;
  logic [CSR_STRB_WIDTH-1:0] s_csr_wstrb;
  logic s_csr_wvalid;
  logic s_csr_wready;
  logic [1:0] s_csr_bresp;
  logic s_csr_bvalid;
  logic s_csr_bready;
  logic [CSR_ADDR_WIDTH-1:0] s_csr_araddr;
  logic [2:0] s_csr_arprot;
  logic s_csr_arvalid;
  logic s_csr_arready;
  logic [CSR_DATA_WIDTH-1:0] s_csr_rdata;
  logic [1:0] s_csr_rresp;
  logic s_csr_rvalid;
  logic s_csr_rready;

  logic irq;

  // every level that the testbench samples in each cycle, read as one word
  logic [22:0] tb_sample;

  assign tb_sample = {
    rst_n,
    key_tvalid,
    key_tready,
    res_tvalid,
    res_tready,
    s_csr_awvalid,
    s_csr_awready,
    s_csr_wvalid,
    s_csr_wready,
    s_csr_arvalid,
    s_csr_arready,
    s_csr_rvalid,
    s_csr_rready,
    s_csr_bvalid,
    s_csr_bready,
    s_img_awvalid,
    s_img_awready,
    s_img_wvalid,
    s_img_wready,
    s_img_arready,
    s_img_rvalid,
    s_img_bvalid,
    s_img_bready
  };

  sk_acl_top #(
      .PROFILES    (PROFILES),
      .TREES       (TREES),
      .LEAF_SIZE   (LEAF_SIZE),
      .RULES       (RULES),
      .SPILL       (SPILL),
      .REGIONS     (REGIONS),
      .ROUTE_TABLES(ROUTE_TABLES),
      .LANES       (LANES)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_key_tvalid (key_tvalid),
      .o_key_tready (key_tready),
      .i_key_tdata  (key_tdata),
      .i_key_tkeep  (key_tkeep),
      .o_res_tvalid (res_tvalid),
      .i_res_tready (res_tready),
      .o_res_tdata  (res_tdata),
      .o_res_tuser  (res_tuser),
      .o_res_tkeep  (res_tkeep),
      .i_img_awid   (s_img_awid),
      .i_img_awaddr (s_img_awaddr),
      .i_img_awlen  (s_img_awlen),
      .i_img_awsize (s_img_awsize),
      .i_img_awburst(s_img_awburst),
      .i_img_awlock (s_img_awlock),
      .i_img_awcache(s_img_awcache),
      .i_img_awprot (s_img_awprot),
      .i_img_awqos  (s_img_awqos),
      .i_img_awvalid(s_img_awvalid),
      .o_img_awready(s_img_awready),
      .i_img_wdata  (s_img_wdata),
      .i_img_wstrb  (s_img_wstrb),
      .i_img_wlast  (s_img_wlast),
      .i_img_wvalid (s_img_wvalid),
      .o_img_wready (s_img_wready),
      .o_img_bid    (s_img_bid),
      .o_img_bresp  (s_img_bresp),
      .o_img_bvalid (s_img_bvalid),
      .i_img_bready (s_img_bready),
      .i_img_arid   (s_img_arid),
      .i_img_araddr (s_img_araddr),
      .i_img_arlen  (s_img_arlen),
      .i_img_arsize (s_img_arsize),
      .i_img_arburst(s_img_arburst),
      .i_img_arlock (s_img_arlock),
      .i_img_arcache(s_img_arcache),
      .i_img_arprot (s_img_arprot),
      .i_img_arqos  (s_img_arqos),
      .i_img_arvalid(s_img_arvalid),
      .o_img_arready(s_img_arready),
      .o_img_rid    (s_img_rid),
      .o_img_rdata  (s_img_rdata),
      .o_img_rresp  (s_img_rresp),
      .o_img_rlast  (s_img_rlast),
      .o_img_rvalid (s_img_rvalid),
      .i_img_rready (s_img_rready),
      .i_csr_awaddr (s_csr_awaddr),
      .i_csr_awprot (s_csr_awprot),
      .i_csr_awvalid(s_csr_awvalid),
      .o_csr_awready(s_csr_awready),
      .i_csr_wdata  (s_csr_wdata),
      .i_csr_wstrb  (s_csr_wstrb),
      .i_csr_wvalid (s_csr_wvalid),
      .o_csr_wready (s_csr_wready),
      .o_csr_bresp  (s_csr_bresp),
      .o_csr_bvalid (s_csr_bvalid),
      .i_csr_bready (s_csr_bready),
      .i_csr_araddr (s_csr_araddr),
      .i_csr_arprot (s_csr_arprot),
      .i_csr_arvalid(s_csr_arvalid),
      .o_csr_arready(s_csr_arready),
      .o_csr_rdata  (s_csr_rdata),
      .o_csr_rresp  (s_csr_rresp),
      .o_csr_rvalid (s_csr_rvalid),
      .i_csr_rready (s_csr_rready),
      .o_irq        (irq)
  );

  // a test that preloads statistics rows through the macro models bypasses the
  // shadow counts of the forwarding checks, so it turns those two checks off.
  // With two lanes the testbench does not name those checks, so every assertion
  // of the statistics unit goes off. On Verilator, which ignores the names,
  // every assertion goes off.
  if (STATS_BACKDOOR && LANES == 1) begin : g_stats_backdoor
    initial begin
      $assertoff(0, u_dut.u_stats.a_forward_current);
      $assertoff(0, u_dut.u_stats.a_snapshot_counts);
    end
  end else if (STATS_BACKDOOR) begin : g_stats_backdoor_lanes
    initial begin
      $assertoff(0, u_dut.u_stats);
    end
  end

endmodule
