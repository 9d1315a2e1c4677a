module sk_ecc_mem #(
    parameter  int                          DEPTH       = 1024,
    parameter  int                          DATA_W      = 64,
    parameter  int                          WORDS       = 1,
    parameter  logic [sk_pkg::MEM_ID_W-1:0] MEM_ID      = '0,
    parameter  int                          ROW_W       = $clog2(DEPTH),
    parameter  int                          LANE        = 0,
    parameter  int                          IMAGE_DEPTH = 1,
    localparam int                          ROW_DATA_W  = WORDS * DATA_W
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    output logic                                 o_init_done,
    input  logic                                 i_key_re,
    input  logic                                 i_key_re_next,
    input  logic                [     ROW_W-1:0] i_key_row,
    output logic                [ROW_DATA_W-1:0] o_key_rdata,
    output logic                [     WORDS-1:0] o_key_corrected,
    output logic                [     WORDS-1:0] o_key_uncorrectable,
    input  sk_pkg::mnt_cmd_t                     i_mnt_cmd,
    output sk_pkg::mnt_status_t                  o_mnt_status
);

  localparam int CW = sk_pkg::secded_cw_width(DATA_W);
  localparam int CODE_W = WORDS * CW;
  localparam int RAM_ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [RAM_ADDR_W-1:0] LAST_ROW = RAM_ADDR_W'(DEPTH - 1);
  localparam int TILE_ROWS = sk_pkg::ram_tile_rows(DEPTH, CODE_W);
  localparam int TILE_LOG = $clog2(sk_pkg::ram_tile_depth(DEPTH, CODE_W));
  localparam int TILE_ADDR_W = sk_pkg::ram_tile_addr_w(DEPTH, CODE_W);
  localparam int GROUPS = sk_pkg::ram_groups(DEPTH, CODE_W);
  localparam int ROW_GROUPS = GROUPS / TILE_ROWS;
  localparam int TURN_W = $clog2(sk_pkg::SCRUB_TURN + 1);
  localparam logic [TURN_W-1:0] SCRUB_TURN = TURN_W'(sk_pkg::SCRUB_TURN);
  localparam int IMAGE_COUNT_W = $clog2(IMAGE_DEPTH + 1);

  typedef enum logic [1:0] {
    SCRUB_IDLE   = 2'd0,
    SCRUB_READ   = 2'd1,
    SCRUB_DECODE = 2'd2,
    SCRUB_WRITE  = 2'd3
  } scrub_state_e;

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

  // free cycles
  // The key enable itself arrives late, so a free cycle is taken from a flop
  // loaded a cycle ahead. A leaf column may be announced and not read.
  logic key_read_r;
  logic free;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) key_read_r <= 1'b0;
    else key_read_r <= i_key_re_next;
  end

  assign free = init_done_r && !key_read_r;

  // command capture
  logic cmd_hit;
  logic image_load;
  logic scrub_load;
  logic [RAM_ADDR_W-1:0] cmd_row;
  logic [CODE_W-1:0] cmd_code;

  assign cmd_hit = i_mnt_cmd.valid && (i_mnt_cmd.mem_id == MEM_ID);
  assign image_load = cmd_hit && !i_mnt_cmd.scrub;
  assign scrub_load = cmd_hit && i_mnt_cmd.scrub;
  assign cmd_row = RAM_ADDR_W'(i_mnt_cmd.row);

  for (genvar word = 0; word < WORDS; word++) begin : g_enc
    sk_secded_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .i_data(i_mnt_cmd.data[word*DATA_W+:DATA_W]),
        .o_code(cmd_code[word*CW+:CW])
    );
  end

  // image entry, the oldest row at position 0
  // Only the copy of the lane named with the marks takes them, so the copies
  // of one memory can be made to differ.
  typedef struct packed {
    logic                         inj_valid;
    logic                         inj_two;
    logic [sk_pkg::INJ_POS_W-1:0] inj_pos1;
    logic [sk_pkg::INJ_POS_W-1:0] inj_pos0;
    logic [RAM_ADDR_W-1:0]        row;
    logic [CODE_W-1:0]            code;
  } image_entry_t;

  image_entry_t image_load_entry;
  image_entry_t image_r[IMAGE_DEPTH];
  image_entry_t image_nxt[IMAGE_DEPTH];
  logic [IMAGE_COUNT_W-1:0] image_count_r;
  logic [IMAGE_COUNT_W-1:0] image_kept;
  logic [IMAGE_COUNT_W-1:0] image_count_nxt;
  logic [RAM_ADDR_W-1:0] image_row;
  logic [CODE_W-1:0] image_code;
  logic image_valid;
  logic image_grant;

  always_comb begin
    image_load_entry.row = cmd_row;
    image_load_entry.code = cmd_code;
    image_load_entry.inj_valid = i_mnt_cmd.inj.valid &&
        (i_mnt_cmd.inj.lane == sk_pkg::LANE_W'(LANE));
    image_load_entry.inj_two = i_mnt_cmd.inj.two;
    image_load_entry.inj_pos1 = i_mnt_cmd.inj.pos1;
    image_load_entry.inj_pos0 = i_mnt_cmd.inj.pos0;
  end

  assign image_kept = image_count_r - IMAGE_COUNT_W'(image_grant);

  for (genvar position = 0; position < IMAGE_DEPTH; position++) begin : g_image
    image_entry_t behind;

    if (position + 1 < IMAGE_DEPTH) begin : g_shift
      assign behind = image_grant ? image_r[position+1] : image_r[position];
    end else begin : g_last
      assign behind = image_r[position];
    end

    assign image_nxt[position] = (image_load && image_kept == IMAGE_COUNT_W'(position)) ?
        image_load_entry : behind;
  end

  assign image_count_nxt = image_kept + IMAGE_COUNT_W'(image_load);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) image_count_r <= '0;
    else image_count_r <= image_count_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (image_load || (image_grant && IMAGE_DEPTH > 1)) image_r <= image_nxt;
  end

  assign image_valid = image_count_r != '0;
  assign image_row   = image_r[0].row;
  assign image_code  = image_r[0].code;

  // scrub entry
  scrub_state_e scrub_state_r;
  scrub_state_e scrub_state_nxt;
  logic [RAM_ADDR_W-1:0] scrub_row_r;
  logic [CODE_W-1:0] scrub_code_r;
  logic [TURN_W-1:0] turn_count_r;
  logic [TURN_W-1:0] turn_count_nxt;
  logic scrub_waiting;
  logic scrub_turn;
  logic scrub_grant;

  assign scrub_waiting = (scrub_state_r == SCRUB_READ) || (scrub_state_r == SCRUB_WRITE);
  assign scrub_turn = scrub_waiting && (turn_count_r == SCRUB_TURN);

  always_ff @(posedge i_clk) begin
    if (scrub_load) scrub_row_r <= cmd_row;
  end

  // grants
  logic read_grant;
  logic write_back_grant;
  logic mnt_grant;
  logic row_overwritten;

  assign image_grant = free && image_valid && !scrub_turn;
  assign scrub_grant = free && scrub_waiting && (scrub_turn || !image_valid);
  assign read_grant = scrub_grant && (scrub_state_r == SCRUB_READ);
  assign write_back_grant = scrub_grant && (scrub_state_r == SCRUB_WRITE);
  assign mnt_grant = image_grant || scrub_grant;
  assign row_overwritten = image_grant && (image_row == scrub_row_r);

  // scrub turn after SCRUB_TURN image writes
  always_comb begin
    turn_count_nxt = turn_count_r;
    if (!scrub_waiting || scrub_grant) turn_count_nxt = '0;
    else if (image_grant) turn_count_nxt = turn_count_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) turn_count_r <= '0;
    else turn_count_r <= turn_count_nxt;
  end

  // injection
  logic [CODE_W-1:0] inj_flip;

  for (genvar bit_index = 0; bit_index < CODE_W; bit_index++) begin : g_inj
    localparam logic [sk_pkg::INJ_POS_W-1:0] POSITION = sk_pkg::INJ_POS_W'(bit_index);
    assign inj_flip[bit_index] = image_r[0].inj_valid && ((image_r[0].inj_pos0 == POSITION) ||
        (image_r[0].inj_two && (image_r[0].inj_pos1 == POSITION)));
  end

  // maintenance access of the next cycle
  // The init sweep, image writes and scrub accesses are decided a cycle ahead,
  // and every control group of the RAM takes them from flops of its own. The
  // key announcement of the next cycle arrives late, so it stays out of these
  // flops, and the registered announcement takes a maintenance access away at
  // the macros instead. Only a key read reaches the macros through gates in
  // its own cycle.
  logic image_valid_nxt;
  logic [RAM_ADDR_W-1:0] image_row_nxt;
  logic [RAM_ADDR_W-1:0] scrub_row_nxt;
  logic scrub_waiting_nxt;
  logic scrub_turn_nxt;
  logic image_first_nxt;
  logic mnt_access_nxt;
  logic mnt_write_nxt;
  logic [RAM_ADDR_W-1:0] access_row_nxt;
  logic [TILE_ROWS-1:0] access_rows_nxt;

  assign image_valid_nxt = image_count_nxt != '0;
  assign image_row_nxt = image_nxt[0].row;
  assign scrub_row_nxt = scrub_load ? cmd_row : scrub_row_r;
  assign scrub_waiting_nxt = (scrub_state_nxt == SCRUB_READ) || (scrub_state_nxt == SCRUB_WRITE);

  // A full turn count means that the entry waited and was not served, so it
  // still waits unless an image write to its row dropped the write-back. This
  // keeps the scrub decode out of the choice of the row.
  assign scrub_turn_nxt = (turn_count_nxt == SCRUB_TURN) &&
      !(scrub_state_r == SCRUB_WRITE && row_overwritten);
  assign image_first_nxt = image_valid_nxt && !scrub_turn_nxt;

  assign mnt_access_nxt = init_done_nxt && (image_first_nxt || scrub_waiting_nxt);
  assign mnt_write_nxt = init_done_nxt && (image_first_nxt || scrub_state_nxt == SCRUB_WRITE);

  always_comb begin
    if (!init_done_nxt) access_row_nxt = init_row_nxt;
    else if (image_first_nxt) access_row_nxt = image_row_nxt;
    else access_row_nxt = scrub_row_nxt;
  end

  assign access_rows_nxt = tile_row_enable(access_row_nxt);

  // control flops of each group, copies within a tile row
  (* keep *) logic [GROUPS-1:0] access_r;
  (* keep *) logic [GROUPS-1:0] write_r;
  (* keep *) logic [TILE_ADDR_W-1:0] access_addr_r[GROUPS];

  for (genvar group = 0; group < GROUPS; group++) begin : g_group
    localparam int ROW = group / ROW_GROUPS;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        access_r[group] <= (ROW == 0);
        write_r[group] <= (ROW == 0);
        access_addr_r[group] <= '0;
      end else begin
        access_r[group] <= access_rows_nxt[ROW] && (!init_done_nxt || mnt_access_nxt);
        write_r[group]  <= access_rows_nxt[ROW] && (!init_done_nxt || mnt_write_nxt);
        if (access_rows_nxt[ROW]) access_addr_r[group] <= TILE_ADDR_W'(access_row_nxt);
      end
    end
  end

  // ram
  logic mnt_open;
  logic [GROUPS-1:0] mnt_select;
  logic [TILE_ROWS-1:0] key_rows;
  logic [GROUPS-1:0] ram_enable;
  logic [GROUPS-1:0] ram_we;
  logic [GROUPS-1:0][TILE_ADDR_W-1:0] ram_addr;
  logic [CODE_W-1:0] ram_wdata;
  logic [CODE_W-1:0] ram_rdata;

  // the init sweep goes first, also while reset holds it at row 0
  assign mnt_open = !init_done_r || !key_read_r;
  // An unannounced key read, which only a reset can bring, must not meet a
  // maintenance access in another tile row, so the key read needs its flop too.
  assign key_rows = (i_key_re && init_done_r && key_read_r) ? tile_row_enable(
      RAM_ADDR_W'(i_key_row)
  ) : '0;

  for (genvar group = 0; group < GROUPS; group++) begin : g_ram_group
    localparam int ROW = group / ROW_GROUPS;

    assign mnt_select[group] = access_r[group] && mnt_open;
    assign ram_enable[group] = mnt_select[group] || key_rows[ROW];
    assign ram_we[group] = write_r[group] && mnt_open;
    assign ram_addr[group] = mnt_select[group] ? access_addr_r[group] : TILE_ADDR_W'(i_key_row);
  end

  always_comb begin
    if (!init_done_r) ram_wdata = '0;
    else if (image_grant) ram_wdata = image_code ^ inj_flip;
    else ram_wdata = scrub_code_r;
  end

  sk_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(CODE_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_enable(ram_enable),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // decode, shared by key and scrub reads
  logic [ROW_DATA_W-1:0] read_data;
  logic [CODE_W-1:0] read_code;
  logic [WORDS-1:0] read_corrected;
  logic [WORDS-1:0] read_uncorrectable;

  for (genvar word = 0; word < WORDS; word++) begin : g_dec
    sk_secded_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .i_code         (ram_rdata[word*CW+:CW]),
        .o_data         (read_data[word*DATA_W+:DATA_W]),
        .o_code         (read_code[word*CW+:CW]),
        .o_corrected    (read_corrected[word]),
        .o_uncorrectable(read_uncorrectable[word])
    );
  end

  assign o_key_rdata = read_data;
  assign o_key_corrected = read_corrected;
  assign o_key_uncorrectable = read_uncorrectable;

  // scrub outcome
  // An image write to the scrubbed row after its read makes the corrected
  // codeword stale, so the write-back is dropped. That includes a write in the
  // cycle the outcome is decoded.
  logic outcome_valid;
  logic outcome_corrected;
  logic outcome_uncorrectable;
  logic scrub_freed;

  assign outcome_valid = scrub_state_r == SCRUB_DECODE;
  assign outcome_uncorrectable = outcome_valid && (|read_uncorrectable);
  assign outcome_corrected = outcome_valid && !(|read_uncorrectable) && (|read_corrected);

  always_comb begin
    scrub_state_nxt = scrub_state_r;
    scrub_freed = 1'b0;
    case (scrub_state_r)
      SCRUB_IDLE: if (scrub_load) scrub_state_nxt = SCRUB_READ;
      SCRUB_READ: if (read_grant) scrub_state_nxt = SCRUB_DECODE;
      SCRUB_DECODE: begin
        if (outcome_corrected && !row_overwritten) begin
          scrub_state_nxt = SCRUB_WRITE;
        end else begin
          scrub_state_nxt = SCRUB_IDLE;
          scrub_freed = 1'b1;
        end
      end
      SCRUB_WRITE: begin
        if (write_back_grant || row_overwritten) begin
          scrub_state_nxt = SCRUB_IDLE;
          scrub_freed = 1'b1;
        end
      end
      default: scrub_state_nxt = SCRUB_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) scrub_state_r <= SCRUB_IDLE;
    else scrub_state_r <= scrub_state_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (outcome_valid) scrub_code_r <= read_code;
  end

  // status
  sk_pkg::mnt_status_t status_r;
  sk_pkg::mnt_status_t status_nxt;

  always_comb begin
    status_nxt.landed = image_grant;
    status_nxt.scrub_corrected = outcome_corrected;
    status_nxt.scrub_uncorrectable = outcome_uncorrectable;
    status_nxt.scrub_freed = scrub_freed;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) status_r <= '0;
    else status_r <= status_nxt;
  end

  assign o_mnt_status = status_r;

  // the bus is wider than any one memory
  logic unused_cmd;
  assign unused_cmd = ^i_mnt_cmd;

  if (ROW_W < RAM_ADDR_W || sk_pkg::ROW_W < RAM_ADDR_W) begin : g_row_w_check
    $error("rows of %0d bits cannot address %0d rows", ROW_W, DEPTH);
  end

  if (ROW_DATA_W > sk_pkg::MAX_ROW_DATA_W) begin : g_data_w_check
    $error("row of %0d bits does not fit the maintenance bus", ROW_DATA_W);
  end

  if (IMAGE_DEPTH < 1 || LANE < 0 || LANE >= sk_pkg::MAX_LANES) begin : g_slot_check
    $error("image depth %0d or lane %0d out of range", IMAGE_DEPTH, LANE);
  end

  if (CODE_W > (1 << sk_pkg::INJ_POS_W)) begin : g_inj_check
    $error("injection positions cannot reach all %0d stored bits", CODE_W);
  end

`ifndef SYNTHESIS
  // free cycles a waiting scrub entry has not been given
  logic [31:0] scrub_passed_r;

  // the access of this cycle as the grants give it, and its decoded rows
  logic ram_en;
  logic ram_write;
  logic [RAM_ADDR_W-1:0] ram_row;
  logic [TILE_ROWS-1:0] ram_rows;

  always_comb begin
    ram_en = !init_done_r || i_key_re || mnt_grant;
    ram_write = !init_done_r || image_grant || write_back_grant;
    if (!init_done_r) ram_row = init_row_r;
    else if (i_key_re) ram_row = RAM_ADDR_W'(i_key_row);
    else if (image_grant) ram_row = image_row;
    else ram_row = scrub_row_r;
    ram_rows = ram_en ? tile_row_enable(ram_row) : '0;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !scrub_waiting || scrub_grant) scrub_passed_r <= '0;
    else if (free) scrub_passed_r <= scrub_passed_r + 1;
  end

  default clocking @(posedge i_clk);
  endclocking

  a_image_entry_room :
  assert property (disable iff (!i_rst_n) image_load |-> 32'(image_count_r) < IMAGE_DEPTH);

  a_scrub_entry_empty :
  assert property (disable iff (!i_rst_n) scrub_load |-> scrub_state_r == SCRUB_IDLE);

  a_cmd_row_range :
  assert property (disable iff (!i_rst_n) cmd_hit |-> 32'(i_mnt_cmd.row) < DEPTH);

  a_inj_image_only :
  assert property (disable iff (!i_rst_n) scrub_load |-> !i_mnt_cmd.inj.valid);

  a_no_key_during_init :
  assert property (disable iff (!i_rst_n) i_key_re |-> init_done_r);

  a_key_read_announced :
  assert property (disable iff (!i_rst_n) i_key_re |-> key_read_r);

  a_key_row_range :
  assert property (disable iff (!i_rst_n) i_key_re |-> 32'(i_key_row) < DEPTH);

  a_one_user :
  assert property (disable iff (!i_rst_n) !(i_key_re && mnt_grant) && !(image_grant && scrub_grant));

  for (genvar group = 0; group < GROUPS; group++) begin : g_group_check
    localparam int ROW = group / ROW_GROUPS;

    a_row_enables_decoded :
    assert property (disable iff (!i_rst_n) ram_enable[group] == ram_rows[ROW]);

    a_group_write :
    assert property (disable iff (!i_rst_n) ram_enable[group] |-> ram_we[group] == ram_write);

    a_group_addr :
    assert property (disable iff (!i_rst_n)
        ram_enable[group] |-> ram_addr[group] == TILE_ADDR_W'(ram_row));
  end

  a_landed_after_write :
  assert property (disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_mnt_status.landed |-> $past(
      free && image_valid
  ));

  a_outcome_after_read :
  assert property (disable iff (!i_rst_n)
      o_mnt_status.scrub_corrected || o_mnt_status.scrub_uncorrectable |->
      !(o_mnt_status.scrub_corrected && o_mnt_status.scrub_uncorrectable) &&
      (!$past(
      i_rst_n
  ) || !$past(
      i_rst_n, 2
  ) || $past(
      read_grant, 2
  )));

  a_freed_after_entry :
  assert property (disable iff (!i_rst_n) o_mnt_status.scrub_freed |->
      scrub_state_r == SCRUB_IDLE && (!$past(
      i_rst_n
  ) || $past(
      scrub_state_r != SCRUB_IDLE
  )));

  a_uncorrectable_freed :
  assert property (disable iff (!i_rst_n)
      o_mnt_status.scrub_uncorrectable |-> o_mnt_status.scrub_freed);

  a_no_write_back_after_uncorrectable :
  assert property (disable iff (!i_rst_n) i_rst_n && outcome_valid && (|read_uncorrectable) |=>
      scrub_state_r == SCRUB_IDLE);

  a_write_back_after_corrected :
  assert property (disable iff (!i_rst_n) $past(
      i_rst_n
  ) && scrub_state_r == SCRUB_WRITE |-> $past(
      scrub_state_r == SCRUB_WRITE || outcome_corrected
  ));

  a_scrub_turn_bound :
  assert property (disable iff (!i_rst_n) scrub_passed_r <= sk_pkg::SCRUB_TURN);

  a_init_done_held :
  assert property (disable iff (!i_rst_n) i_rst_n && o_init_done |=> o_init_done);

  // the flops of the next access follow the grants exactly
  a_scrub_turn_next :
  assert property (disable iff (!i_rst_n) scrub_turn_nxt == (scrub_waiting_nxt &&
      turn_count_nxt == SCRUB_TURN));

  a_maintenance_flops :
  assert property (disable iff (!i_rst_n)
      (|mnt_select) == (!init_done_r || mnt_grant) && (|ram_we) == ram_write);

  a_flops_without_key :
  assert property (disable iff (!i_rst_n) init_done_r && !key_read_r |-> mnt_select == access_r);
`endif

endmodule
