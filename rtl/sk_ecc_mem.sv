module sk_ecc_mem #(
    parameter  int DEPTH      = 1024,
    parameter  int DATA_W     = 64,
    parameter  int WORDS      = 1,
    parameter  int ROW_W      = $clog2(DEPTH),
    localparam int ROW_DATA_W = WORDS * DATA_W
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    output logic                         o_init_done,
    // key read
    input  logic                         i_key_re,
    input  logic                         i_key_re_next,
    input  logic [            ROW_W-1:0] i_key_row,
    output logic [       ROW_DATA_W-1:0] o_key_rdata,
    output logic [            WORDS-1:0] o_key_corrected,
    output logic [            WORDS-1:0] o_key_uncorrectable,
    // maintenance
    input  logic                         i_mnt_valid,
    output logic                         o_mnt_ready,
    input  logic                         i_mnt_write,
    input  logic [            ROW_W-1:0] i_mnt_row,
    input  logic [       ROW_DATA_W-1:0] i_mnt_wdata,
    output logic                         o_mnt_rvalid,
    output logic [       ROW_DATA_W-1:0] o_mnt_rdata,
    output logic [            WORDS-1:0] o_mnt_rcorrected,
    output logic [            WORDS-1:0] o_mnt_runcorrectable,
    // error injection
    input  logic                         i_inj_valid,
    input  logic [sk_pkg::INJ_POS_W-1:0] i_inj_pos0,
    input  logic [sk_pkg::INJ_POS_W-1:0] i_inj_pos1,
    input  logic                         i_inj_two,
    output logic                         o_inj_taken
);

  localparam int CW = sk_pkg::secded_cw_width(DATA_W);
  localparam int CODE_W = WORDS * CW;
  localparam int RAM_ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [RAM_ADDR_W-1:0] LAST_ROW = RAM_ADDR_W'(DEPTH - 1);
  localparam int TILE_ROWS = sk_pkg::ram_tile_rows(DEPTH, CODE_W);
  localparam int TILE_LOG = $clog2(sk_pkg::ram_tile_depth(DEPTH, CODE_W));

  function automatic logic [TILE_ROWS-1:0] tile_row_enable(logic [RAM_ADDR_W-1:0] row);
    logic [TILE_ROWS-1:0] enable;
    enable = '0;
    enable[32'(row)>>TILE_LOG] = 1'b1;
    return enable;
  endfunction

  // initialization sweep
  logic init_done_r;
  logic init_done_nxt;
  logic [RAM_ADDR_W-1:0] init_row_r;
  logic [RAM_ADDR_W-1:0] init_row_nxt;

  always_comb begin
    init_row_nxt  = init_row_r;
    init_done_nxt = init_done_r;
    if (!init_done_r) begin
      init_row_nxt  = init_row_r + 1'b1;
      init_done_nxt = (init_row_r == LAST_ROW);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      init_row_r  <= '0;
      init_done_r <= 1'b0;
    end else begin
      init_row_r  <= init_row_nxt;
      init_done_r <= init_done_nxt;
    end
  end

  assign o_init_done = init_done_r;

  // maintenance stage
  // A request is registered in the first cycle it is shown and granted only
  // from the register, so no logic of the requester reaches the macro pins.
  // The requester holds a waiting request, so the stage always matches it.
  logic stage_valid_r;
  logic stage_write_r;
  logic [RAM_ADDR_W-1:0] stage_row_r;
  logic [CODE_W-1:0] stage_code_r;
  logic [TILE_ROWS-1:0] stage_rows_r;
  logic [CODE_W-1:0] mnt_code;

  for (genvar word = 0; word < WORDS; word++) begin : g_enc
    sk_secded_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .i_data(i_mnt_wdata[word*DATA_W+:DATA_W]),
        .o_code(mnt_code[word*CW+:CW])
    );
  end

  // port arbitration
  // The grant takes the key read from a flop loaded a cycle ahead, because the
  // key enable itself arrives late. A leaf column may be announced and not read.
  logic key_read_r;
  logic mnt_grant;
  logic mnt_write_grant;
  logic mnt_read_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) key_read_r <= 1'b0;
    else key_read_r <= i_key_re_next;
  end

  assign mnt_grant = stage_valid_r && init_done_r && !key_read_r;
  assign mnt_write_grant = mnt_grant && stage_write_r;
  assign mnt_read_grant = mnt_grant && !stage_write_r;
  assign o_mnt_ready = mnt_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage_valid_r <= 1'b0;
      stage_write_r <= 1'b0;
      stage_rows_r  <= '0;
    end else begin
      stage_valid_r <= i_mnt_valid && !mnt_grant;
      stage_write_r <= i_mnt_write;
      stage_rows_r  <= tile_row_enable(RAM_ADDR_W'(i_mnt_row));
    end
  end

  always_ff @(posedge i_clk) begin
    stage_row_r  <= RAM_ADDR_W'(i_mnt_row);
    stage_code_r <= mnt_code;
  end

  // injection
  logic [CODE_W-1:0] inj_flip;

  assign o_inj_taken = i_inj_valid && mnt_write_grant;

  for (genvar bit_index = 0; bit_index < CODE_W; bit_index++) begin : g_inj
    localparam logic [sk_pkg::INJ_POS_W-1:0] POSITION = sk_pkg::INJ_POS_W'(bit_index);
    assign inj_flip[bit_index] = o_inj_taken &&
        ((i_inj_pos0 == POSITION) || (i_inj_two && (i_inj_pos1 == POSITION)));
  end

  // ram
  logic ram_en;
  logic ram_we;
  logic [RAM_ADDR_W-1:0] ram_addr;
  logic [TILE_ROWS-1:0] ram_rows;
  logic [CODE_W-1:0] ram_wdata;
  logic [CODE_W-1:0] ram_rdata;

  always_comb begin
    ram_en = !init_done_r || i_key_re || mnt_grant;
    ram_we = !init_done_r || mnt_write_grant;
    if (!init_done_r) begin
      ram_addr = init_row_r;
      ram_rows = tile_row_enable(init_row_r);
    end else if (i_key_re) begin
      ram_addr = RAM_ADDR_W'(i_key_row);
      ram_rows = tile_row_enable(RAM_ADDR_W'(i_key_row));
    end else begin
      ram_addr = stage_row_r;
      ram_rows = stage_rows_r & {TILE_ROWS{mnt_grant}};
    end
    ram_wdata = init_done_r ? (stage_code_r ^ inj_flip) : '0;
  end

  sk_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(CODE_W)
  ) u_ram (
      .i_clk       (i_clk),
      .i_en        (ram_en),
      .i_row_enable(ram_rows),
      .i_we        (ram_we),
      .i_addr      (ram_addr),
      .i_wdata     (ram_wdata),
      .o_rdata     (ram_rdata)
  );

  // decode, shared by key and maintenance reads
  logic [ROW_DATA_W-1:0] read_data;
  logic [WORDS-1:0] read_corrected;
  logic [WORDS-1:0] read_uncorrectable;

  for (genvar word = 0; word < WORDS; word++) begin : g_dec
    sk_secded_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .i_code         (ram_rdata[word*CW+:CW]),
        .o_data         (read_data[word*DATA_W+:DATA_W]),
        .o_corrected    (read_corrected[word]),
        .o_uncorrectable(read_uncorrectable[word])
    );
  end

  assign o_key_rdata = read_data;
  assign o_key_corrected = read_corrected;
  assign o_key_uncorrectable = read_uncorrectable;

  // maintenance read return
  logic mnt_read_r;
  logic mnt_rvalid_r;
  logic [ROW_DATA_W-1:0] mnt_rdata_r;
  logic [WORDS-1:0] mnt_rcorrected_r;
  logic [WORDS-1:0] mnt_runcorrectable_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mnt_read_r <= 1'b0;
      mnt_rvalid_r <= 1'b0;
      mnt_rcorrected_r <= '0;
      mnt_runcorrectable_r <= '0;
    end else begin
      mnt_read_r   <= mnt_read_grant;
      mnt_rvalid_r <= mnt_read_r;
      if (mnt_read_r) begin
        mnt_rcorrected_r <= read_corrected;
        mnt_runcorrectable_r <= read_uncorrectable;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (mnt_read_r) mnt_rdata_r <= read_data;
  end

  assign o_mnt_rvalid = mnt_rvalid_r;
  assign o_mnt_rdata = mnt_rdata_r;
  assign o_mnt_rcorrected = mnt_rcorrected_r;
  assign o_mnt_runcorrectable = mnt_runcorrectable_r;

  if (ROW_W < RAM_ADDR_W) begin : g_row_w_check
    $error("ROW_W %0d cannot address %0d rows", ROW_W, DEPTH);
  end

  if (CODE_W > (1 << sk_pkg::INJ_POS_W)) begin : g_inj_check
    $error("injection positions cannot reach all %0d stored bits", CODE_W);
  end

`ifndef SYNTHESIS
  logic mnt_waiting;
  logic [ROW_W+ROW_DATA_W:0] mnt_request;

  assign mnt_waiting = i_mnt_valid && !o_mnt_ready;
  // the data of a read request is not used, so only a write's data must hold
  assign mnt_request = {i_mnt_write, i_mnt_row, i_mnt_write ? i_mnt_wdata : ROW_DATA_W'(0)};

  default clocking @(posedge i_clk);
  endclocking

  a_no_key_during_init :
  assert property (disable iff (!i_rst_n) i_key_re |-> init_done_r);

  a_one_user :
  assert property (disable iff (!i_rst_n) !(i_key_re && mnt_grant));

  a_key_read_announced :
  assert property (disable iff (!i_rst_n) i_key_re |-> key_read_r);

  a_mnt_held :
  assert property (disable iff (!i_rst_n) mnt_waiting |=> i_mnt_valid && $stable(mnt_request));

  a_key_row_range :
  assert property (disable iff (!i_rst_n) i_key_re |-> 32'(i_key_row) < DEPTH);

  a_mnt_row_range :
  assert property (disable iff (!i_rst_n) i_mnt_valid |-> 32'(i_mnt_row) < DEPTH);

  a_stage_matches_request :
  assert property (disable iff (!i_rst_n) stage_valid_r |-> i_mnt_valid &&
      stage_write_r == i_mnt_write && stage_row_r == RAM_ADDR_W'(i_mnt_row) &&
      (!stage_write_r || stage_code_r == mnt_code));

  a_row_enables_decoded :
  assert property (disable iff (!i_rst_n) ram_rows == (ram_en ? tile_row_enable(
      ram_addr
  ) : TILE_ROWS'(0)));

  a_grant_from_stage :
  assert property (disable iff (!i_rst_n) o_mnt_ready |-> $past(i_mnt_valid));

  a_read_return :
  assert property (disable iff (!i_rst_n) mnt_read_grant |-> ##2 o_mnt_rvalid);

  a_return_after_read :
  assert property (disable iff (!i_rst_n) o_mnt_rvalid |-> $past(mnt_read_grant, 2));

  a_init_done_held :
  assert property (disable iff (!i_rst_n) o_init_done |=> o_init_done);
`endif

endmodule
