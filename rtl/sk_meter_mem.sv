module sk_meter_mem
  import sk_pkg::*;
#(
    parameter  int RULES     = 32768,
    parameter  int LANES     = 1,
    localparam int RULE_BITS = $clog2(RULES),
    localparam int BANKS     = LANES * LANES,
    localparam int DATA_W    = METER_ROW_W + LANES - 1,
    localparam int CW        = secded_cw_width(DATA_W)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    output logic                       o_init_done,
    // request stage, reader r reads banks (0, r) and (1, r)
    input  logic                       i_read         [LANES],
    input  logic       [RULE_BITS-1:0] i_read_rule    [LANES],
    // correct stage
    output meter_row_t                 o_row          [LANES],
    output logic       [          1:0] o_tags         [LANES],
    output logic       [    BANKS-1:0] o_corrected,
    output logic       [    BANKS-1:0] o_uncorrectable,
    // result stage, writer w writes banks (w, 0) and (w, 1)
    input  logic                       i_write        [LANES],
    input  logic       [RULE_BITS-1:0] i_write_rule   [LANES],
    input  logic       [   DATA_W-1:0] i_write_data   [LANES],
    input  logic       [       CW-1:0] i_flip         [BANKS]
);

  localparam logic [RULE_BITS-1:0] LAST_RULE = RULE_BITS'(RULES - 1);
  localparam int TAG = METER_ROW_W;
  localparam int TILE_ROWS = ram_tile_rows(RULES, CW, RAM_1R1W);
  localparam int TILE_LOG = $clog2(ram_tile_depth(RULES, CW, RAM_1R1W));
  localparam int TILE_ADDR_W = ram_tile_addr_w(RULES, CW, RAM_1R1W);
  localparam int GROUPS = ram_groups(RULES, CW, RAM_1R1W);
  localparam int ROW_GROUPS = GROUPS / TILE_ROWS;

  function automatic logic [TILE_ROWS-1:0] tile_row_enable(logic [RULE_BITS-1:0] rule);
    logic [TILE_ROWS-1:0] enable;
    enable = '0;
    enable[32'(rule)>>TILE_LOG] = 1'b1;
    return enable;
  endfunction

  // initialization sweep, writing the zero codeword of the full row
  logic                 init_done_r;
  logic                 init_done_nxt;
  logic [RULE_BITS-1:0] init_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_done_r <= 1'b0;
      init_row_r  <= '0;
    end else if (!init_done_r) begin
      init_done_r <= (init_row_r == LAST_RULE);
      init_row_r  <= init_row_r + 1'b1;
    end
  end

  assign init_done_nxt = init_done_r || (init_row_r == LAST_RULE);
  assign o_init_done   = init_done_r;

  // encoders, one per writer
  logic [CW-1:0] write_code[LANES];

  for (genvar writer = 0; writer < LANES; writer++) begin : g_encode
    sk_secded_enc #(
        .DATA_W(DATA_W)
    ) u_encode (
        .i_data(i_write_data[writer]),
        .o_code(write_code[writer])
    );
  end

  // banks
  logic [DATA_W-1:0] read_data[BANKS];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    localparam int WRITER = bank / LANES;
    localparam int READER = bank % LANES;

    logic [TILE_ROWS-1:0] read_rows_nxt;
    logic [TILE_ROWS-1:0] write_rows_nxt;
    logic write_nxt;
    logic [RULE_BITS-1:0] write_rule_nxt;

    always_comb begin
      read_rows_nxt  = i_read[READER] ? tile_row_enable(i_read_rule[READER]) : '0;
      write_nxt      = !init_done_nxt || i_write[WRITER];
      write_rule_nxt = init_done_nxt ? i_write_rule[WRITER] : init_row_r + 1'b1;
      write_rows_nxt = write_nxt ? tile_row_enable(write_rule_nxt) : '0;
    end

    // each control group of a tile row takes its enables and addresses from flops of its own
    logic [GROUPS-1:0] ram_read_r;
    logic [GROUPS-1:0][TILE_ADDR_W-1:0] ram_raddr_r;
    logic [GROUPS-1:0] ram_write_r;
    logic [GROUPS-1:0][TILE_ADDR_W-1:0] ram_waddr_r;
    logic [CW-1:0] ram_wdata_r;
    logic [CW-1:0] ram_rdata;

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      localparam int ROW = group / ROW_GROUPS;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          ram_read_r[group]  <= 1'b0;
          ram_raddr_r[group] <= '0;
          ram_write_r[group] <= (ROW == 0);
          ram_waddr_r[group] <= '0;
        end else begin
          ram_read_r[group]  <= read_rows_nxt[ROW];
          ram_write_r[group] <= write_rows_nxt[ROW];
          if (read_rows_nxt[ROW]) ram_raddr_r[group] <= TILE_ADDR_W'(i_read_rule[READER]);
          if (write_rows_nxt[ROW]) ram_waddr_r[group] <= TILE_ADDR_W'(write_rule_nxt);
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) ram_wdata_r <= '0;
      else if (!init_done_nxt) ram_wdata_r <= '0;
      else if (i_write[WRITER]) ram_wdata_r <= write_code[WRITER] ^ i_flip[bank];
    end

    sk_ram_1r1w #(
        .DEPTH(RULES),
        .WIDTH(CW)
    ) u_ram (
        .i_clk  (i_clk),
        .i_re   (ram_read_r),
        .i_raddr(ram_raddr_r),
        .o_rdata(ram_rdata),
        .i_we   (ram_write_r),
        .i_waddr(ram_waddr_r),
        .i_wdata(ram_wdata_r)
    );

    // correct stage
    logic [CW-1:0] corrected_code;

    sk_secded_dec #(
        .DATA_W(DATA_W)
    ) u_decode (
        .i_code         (ram_rdata),
        .o_data         (read_data[bank]),
        .o_code         (corrected_code),
        .o_corrected    (o_corrected[bank]),
        .o_uncorrectable(o_uncorrectable[bank])
    );

    logic unused_code;
    assign unused_code = ^corrected_code;
  end

  // A reader takes writer 0's row when the two tags are equal and writer 1's
  // row otherwise.
  for (genvar reader = 0; reader < LANES; reader++) begin : g_reader
    if (LANES == 1) begin : g_one
      assign o_row[reader]  = read_data[reader][METER_ROW_W-1:0];
      assign o_tags[reader] = '0;
    end else begin : g_two
      logic [DATA_W-1:0] first;
      logic [DATA_W-1:0] second;

      assign first = read_data[reader];
      assign second = read_data[LANES+reader];
      assign o_tags[reader] = {second[TAG], first[TAG]};
      assign o_row[reader] = (first[TAG] == second[TAG]) ? first[METER_ROW_W-1:0] :
          second[METER_ROW_W-1:0];
    end
  end

  if (LANES < 1 || LANES > MAX_LANES) begin : g_lanes_check
    $error("meter memory takes 1 or 2 lanes, not %0d", LANES);
  end

  if (RULES < 2 || RULES != (1 << RULE_BITS)) begin : g_rules_check
    $error("meter memory needs a power-of-two rule count, not %0d", RULES);
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  logic [DATA_W-1:0] zero_data;
  logic [CW-1:0] zero_code;

  assign zero_data = '0;

  sk_secded_enc #(
      .DATA_W(DATA_W)
  ) u_zero (
      .i_data(zero_data),
      .o_code(zero_code)
  );

  a_full_row_code :
  assert property (disable iff (!i_rst_n) zero_code == '0);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    a_no_read_during_init :
    assert property (disable iff (!i_rst_n) i_read[lane] |-> init_done_r);

    a_no_write_during_init :
    assert property (disable iff (!i_rst_n) i_write[lane] |-> init_done_r);
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_check
    localparam int READER = bank % LANES;

    logic [RULE_BITS-1:0] read_rule_r;
    logic [RULE_BITS-1:0] write_rule_r;
    logic read_r;
    logic write_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        read_r <= 1'b0;
        write_r <= 1'b0;
        read_rule_r <= '0;
        write_rule_r <= '0;
      end else begin
        read_r <= i_read[READER];
        write_r <= g_bank[bank].write_nxt;
        read_rule_r <= i_read_rule[READER];
        write_rule_r <= g_bank[bank].write_rule_nxt;
      end
    end

    for (genvar group = 0; group < GROUPS; group++) begin : g_group_check
      localparam int ROW = group / ROW_GROUPS;

      a_read_flops :
      assert property (disable iff (!i_rst_n) $past(
          i_rst_n
      ) |-> g_bank[bank].ram_read_r[group] == (read_r && (32'(read_rule_r) >> TILE_LOG) == ROW) &&
          (!g_bank[bank].ram_read_r[group] ||
           g_bank[bank].ram_raddr_r[group] == TILE_ADDR_W'(read_rule_r)));

      a_write_flops :
      assert property (disable iff (!i_rst_n) $past(
          i_rst_n
      ) |-> g_bank[bank].ram_write_r[group] == (write_r && (32'(write_rule_r) >> TILE_LOG) == ROW)
          && (!g_bank[bank].ram_write_r[group] ||
              g_bank[bank].ram_waddr_r[group] == TILE_ADDR_W'(write_rule_r)));
    end
  end
`endif

endmodule
