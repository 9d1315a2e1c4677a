module sk_img_write
  import sk_pkg::*;
#(
    parameter int TREES = 4,
    parameter int LEAF_SIZE = 8,
    parameter int REGIONS = 32
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_init_done,

    input logic [IMG_ID_W-1:0] i_img_awid,
    input logic [IMG_ADDR_W-1:0] i_img_awaddr,
    input logic [7:0] i_img_awlen,
    input logic [2:0] i_img_awsize,
    input logic [1:0] i_img_awburst,
    input logic i_img_awlock,
    input logic [3:0] i_img_awcache,
    input logic [2:0] i_img_awprot,
    input logic [3:0] i_img_awqos,
    input logic i_img_awvalid,
    output logic o_img_awready,

    input logic [IMG_DATA_W-1:0] i_img_wdata,
    input logic [IMG_DATA_W/8-1:0] i_img_wstrb,
    input logic i_img_wlast,
    input logic i_img_wvalid,
    output logic o_img_wready,

    output logic [IMG_ID_W-1:0] o_img_bid,
    output logic [1:0] o_img_bresp,
    output logic o_img_bvalid,
    input logic i_img_bready,

    input logic [IMG_ID_W-1:0] i_img_arid,
    input logic [IMG_ADDR_W-1:0] i_img_araddr,
    input logic [7:0] i_img_arlen,
    input logic [2:0] i_img_arsize,
    input logic [1:0] i_img_arburst,
    input logic i_img_arlock,
    input logic [3:0] i_img_arcache,
    input logic [2:0] i_img_arprot,
    input logic [3:0] i_img_arqos,
    input logic i_img_arvalid,
    output logic o_img_arready,

    output logic [IMG_ID_W-1:0] o_img_rid,
    output logic [IMG_DATA_W-1:0] o_img_rdata,
    output logic [1:0] o_img_rresp,
    output logic o_img_rlast,
    output logic o_img_rvalid,
    input logic i_img_rready,

    input region_state_e i_state[TREES][REGIONS],
    output logic [TREE_W-1:0] o_lookup_pipeline,
    output logic [REGION_W-1:0] o_lookup_region,
    output mem_e o_lookup_mem,
    input bounds_t i_lookup_bounds,
    input logic i_lookup_valid,
    input logic i_commit_evaluate,
    output logic [TREES-1:0][REGIONS-1:0] o_pending,
    input logic [REGION_W-1:0] i_query_region[TREES],
    input logic [TREES-1:0][REGIONS-1:0] i_query_select,
    output logic [TREES-1:0] o_query_pending,

    output img_row_t o_row,
    input logic i_row_ready,
    input logic [3:0] i_landed_count[BURSTS],

    input logic [TREE_W-1:0] i_region_pipeline,
    input logic [REGION_W-1:0] i_region_index,
    output logic [15:0] o_region_pending,

    output logic o_image_error,
    output logic o_idle
);

  localparam int TAG_W = BURST_TAG_W;
  localparam int LEAF_LOG = $clog2(LEAF_SIZE);
  localparam int INDEX_W = IMG_OFFSET_W - 4;
  localparam int FIRST_W = ROW_W + 3;
  localparam int COUNT_W = 9;
  localparam int PENDING_W = COUNT_W + TAG_W;
  localparam logic [2:0] BEAT_SIZE = 3'($clog2(IMG_BEAT_BYTES));
  localparam logic [1:0] BURST_INCR = 2'b01;

  // address peek: the burst is checked before AWREADY is raised
  logic peek_valid_r;
  logic [IMG_ID_W-1:0] peek_id_r;
  logic [IMG_ADDR_W-1:0] peek_addr_r;
  logic [TREES-1:0][REGIONS-1:0] peek_select_r;
  logic [7:0] peek_len_r;
  logic [2:0] peek_size_r;
  logic [1:0] peek_burst_r;

  logic look_valid_r;
  bounds_t look_bounds_r;
  logic [INDEX_W:0] look_first_row_r;
  logic [INDEX_W:0] look_last_row_r;

  logic go_r;
  logic [1:0] go_resp_r;
  logic [COUNT_W-1:0] go_rows_r;
  logic [FIRST_W-1:0] go_first_r;

  mem_e peek_mem;
  logic [TREE_W-1:0] peek_pipeline;
  logic [REGION_W-1:0] peek_region;
  logic [IMG_OFFSET_W-1:0] peek_offset;
  logic peek_four;
  logic peek_unmapped;
  region_state_e peek_state;
  logic peek_held;
  logic [COUNT_W-1:0] peek_rows;
  logic [INDEX_W-1:0] peek_first;
  logic [INDEX_W:0] peek_last;
  logic [INDEX_W:0] first_row;
  logic [INDEX_W:0] last_row;
  logic peek_malformed;
  logic peek_in_bounds;
  logic [1:0] peek_resp;
  logic decide;
  logic aw_handshake;
  logic aw_accept;
  logic table_room;

  assign peek_mem = mem_e'(peek_addr_r[IMG_TARGET_LSB+:4]);
  assign peek_pipeline = peek_addr_r[IMG_PIPE_LSB+:TREE_W];
  assign peek_region = peek_addr_r[IMG_REGION_LSB+:REGION_W];
  assign peek_offset = peek_addr_r[IMG_OFFSET_W-1:0];
  assign peek_four = four_beat(peek_mem);
  assign peek_unmapped = {1'b0, peek_mem} > {1'b0, MEM_ACTION} ||
      {1'b0, peek_pipeline} >= (TREE_W + 1)'(TREES) ||
      {1'b0, peek_region} >= (REGION_W + 1)'(REGIONS);

  // The region of the peeked address is decoded to one-hot as the address is
  // taken, so its state is an and-or behind flops and its pending bits are one
  // gate each. An unmapped region selects nothing and reads FREE.
  logic [TREES-1:0][REGIONS-1:0] aw_select;

  always_comb begin
    for (int p = 0; p < TREES; p++) begin
      for (int r = 0; r < REGIONS; r++) begin
        aw_select[p][r] = i_img_awaddr[IMG_PIPE_LSB+:TREE_W] == TREE_W'(p) &&
            i_img_awaddr[IMG_REGION_LSB+:REGION_W] == REGION_W'(r);
      end
    end
  end

  always_comb begin
    logic [1:0] state;
    state = '0;
    for (int p = 0; p < TREES; p++) begin
      for (int r = 0; r < REGIONS; r++) begin
        state = state | ({2{peek_select_r[p][r]}} & i_state[p][r]);
      end
    end
    peek_state = region_state_e'(state);
  end

  // row range of the burst, in slots for the leaf
  always_comb begin
    peek_rows = peek_four ? COUNT_W'(({1'b0, peek_len_r} + 9'd1) >> 2) :
        COUNT_W'({1'b0, peek_len_r} + 9'd1);
    peek_first = peek_four ? INDEX_W'(peek_offset >> 6) : INDEX_W'(peek_offset >> 4);
    peek_last = {1'b0, peek_first} + (INDEX_W + 1)'(peek_four ? {2'b00, peek_len_r[7:2]} :
        peek_len_r);
    first_row = {1'b0, peek_first};
    last_row = peek_last;
    if (peek_mem == MEM_LEAF) begin
      first_row = first_row >> LEAF_LOG;
      last_row  = last_row >> LEAF_LOG;
    end
    peek_malformed = peek_size_r != BEAT_SIZE || peek_burst_r != BURST_INCR ||
        (peek_four ? (peek_offset[5:0] != '0 || peek_len_r[1:0] != 2'b11) :
        peek_offset[3:0] != '0);
    peek_in_bounds = look_first_row_r >= (INDEX_W + 1)'(look_bounds_r.first) &&
        look_last_row_r <= (INDEX_W + 1)'(look_bounds_r.last);
    peek_held = !peek_unmapped && !peek_malformed &&
        peek_state inside {REGION_DRAINING, REGION_RETIRING};
    if (peek_unmapped) begin
      peek_resp = RESP_DECERR;
    end else if (peek_state == REGION_ACTIVE || peek_malformed || !peek_in_bounds) begin
      peek_resp = RESP_SLVERR;
    end else begin
      peek_resp = RESP_OKAY;
    end
  end

  assign o_lookup_pipeline = peek_pipeline;
  assign o_lookup_region = peek_region;
  assign o_lookup_mem = peek_mem;

  // bounds are looked up a cycle ahead of the decision, never while a bounds write is in flight
  // a commit evaluated in the decision cycle would leave the state stale, so the decision waits
  assign decide = look_valid_r && !go_r && !peek_held && !i_commit_evaluate && table_room;
  assign aw_handshake = go_r && i_img_awvalid;
  assign aw_accept = aw_handshake && go_resp_r == RESP_OKAY;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peek_valid_r <= 1'b0;
      look_valid_r <= 1'b0;
      go_r <= 1'b0;
    end else begin
      look_valid_r <= peek_valid_r && !go_r && i_lookup_valid;
      if (aw_handshake) begin
        peek_valid_r <= 1'b0;
      end else if (!peek_valid_r && i_img_awvalid && i_init_done) begin
        peek_valid_r <= 1'b1;
      end
      go_r <= go_r ? !aw_handshake : decide;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peek_id_r <= '0;
      peek_addr_r <= '0;
      peek_select_r <= (TREES * REGIONS)'(1);
      peek_len_r <= '0;
      peek_size_r <= '0;
      peek_burst_r <= '0;
      look_bounds_r <= '0;
      look_first_row_r <= '0;
      look_last_row_r <= '0;
      go_resp_r <= RESP_OKAY;
      go_rows_r <= '0;
      go_first_r <= '0;
    end else begin
      look_bounds_r <= i_lookup_bounds;
      look_first_row_r <= first_row;
      look_last_row_r <= last_row;
      if (!peek_valid_r) begin
        peek_id_r <= i_img_awid;
        peek_addr_r <= i_img_awaddr;
        peek_select_r <= aw_select;
        peek_len_r <= i_img_awlen;
        peek_size_r <= i_img_awsize;
        peek_burst_r <= i_img_awburst;
      end
      if (decide) begin
        go_resp_r  <= peek_resp;
        go_rows_r  <= peek_rows;
        go_first_r <= FIRST_W'(peek_first);
      end
    end
  end

  assign o_img_awready = i_rst_n && go_r;

  // bursts in address order, until their response is taken
  logic [BURSTS-1:0] entry_valid_r;
  logic [BURSTS-1:0] entry_done_r;
  logic [BURSTS-1:0] entry_strobe_error_r;
  logic [IMG_ID_W-1:0] entry_id_r[BURSTS];
  logic [1:0] entry_resp_r[BURSTS];
  mem_e entry_mem_r[BURSTS];
  logic [TREE_W-1:0] entry_pipeline_r[BURSTS];
  logic [REGION_W-1:0] entry_region_r[BURSTS];
  logic [FIRST_W-1:0] entry_first_r[BURSTS];
  logic [7:0] entry_len_r[BURSTS];
  logic [COUNT_W-1:0] entry_remaining_r[BURSTS];

  logic [TAG_W-1:0] allocate_ptr_r;
  logic [TAG_W-1:0] response_ptr_r;

  assign table_room = !entry_valid_r[allocate_ptr_r];

  // write data, assembled into rows
  logic [TAG_W-1:0] load_tag;
  logic load_ready;
  logic load_refused;
  logic [TAG_W-1:0] current;
  logic burst_done;
  logic row_discard;

  assign load_ready   = entry_valid_r[load_tag] && !entry_done_r[load_tag];
  assign load_refused = entry_resp_r[load_tag] != RESP_OKAY;

  sk_img_data #(
      .LEAF_SIZE(LEAF_SIZE),
      .FIRST_W  (FIRST_W)
  ) u_data (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_img_wdata    (i_img_wdata),
      .i_img_wstrb    (i_img_wstrb),
      .i_img_wlast    (i_img_wlast),
      .i_img_wvalid   (i_img_wvalid),
      .o_img_wready   (o_img_wready),
      .o_load_tag     (load_tag),
      .i_load_ready   (load_ready),
      .i_load_refused (load_refused),
      .i_load_mem     (entry_mem_r[load_tag]),
      .i_load_pipeline(entry_pipeline_r[load_tag]),
      .i_load_first   (entry_first_r[load_tag]),
      .i_load_len     (entry_len_r[load_tag]),
      .o_tag          (current),
      .o_burst_done   (burst_done),
      .o_row_discard  (row_discard),
      .o_row          (o_row),
      .i_row_ready    (i_row_ready)
  );

  // rows counted landed per burst
  logic [COUNT_W-1:0] landed_count[BURSTS];

  always_comb begin
    for (int e = 0; e < BURSTS; e++) begin
      landed_count[e] = COUNT_W'(i_landed_count[e]);
    end
  end

  // write response, in address order once every row is counted landed
  // B waits for the same count registers that the pending map reads, so a commit
  // handshaken after B never finds the burst's rows pending
  logic bvalid_r;
  logic [IMG_ID_W-1:0] bid_r;
  logic [1:0] bresp_r;
  logic response_load;
  logic image_error_r;

  assign response_load = entry_valid_r[response_ptr_r] && entry_done_r[response_ptr_r] &&
      entry_remaining_r[response_ptr_r] == '0 && (!bvalid_r || i_img_bready);

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < BURSTS; e++) begin
      if (!i_rst_n) begin
        entry_valid_r[e] <= 1'b0;
        entry_done_r[e] <= 1'b0;
        entry_strobe_error_r[e] <= 1'b0;
        entry_remaining_r[e] <= '0;
      end else if (aw_handshake && allocate_ptr_r == TAG_W'(e)) begin
        entry_valid_r[e] <= 1'b1;
        entry_done_r[e] <= 1'b0;
        entry_strobe_error_r[e] <= 1'b0;
        entry_remaining_r[e] <= aw_accept ? go_rows_r : '0;
      end else begin
        if (response_load && response_ptr_r == TAG_W'(e)) begin
          entry_valid_r[e] <= 1'b0;
        end
        if (burst_done && current == TAG_W'(e)) begin
          entry_done_r[e] <= 1'b1;
        end
        if (row_discard && current == TAG_W'(e)) begin
          entry_strobe_error_r[e] <= 1'b1;
        end
        entry_remaining_r[e] <= entry_remaining_r[e] - landed_count[e] -
            COUNT_W'(row_discard && current == TAG_W'(e));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < BURSTS; e++) begin
      if (!i_rst_n) begin
        entry_id_r[e] <= '0;
        entry_resp_r[e] <= RESP_OKAY;
        entry_mem_r[e] <= MEM_CUT0;
        entry_pipeline_r[e] <= '0;
        entry_region_r[e] <= '0;
        entry_first_r[e] <= '0;
        entry_len_r[e] <= '0;
      end else if (aw_handshake && allocate_ptr_r == TAG_W'(e)) begin
        entry_id_r[e] <= peek_id_r;
        entry_resp_r[e] <= go_resp_r;
        entry_mem_r[e] <= peek_mem;
        entry_pipeline_r[e] <= peek_pipeline;
        entry_region_r[e] <= peek_region;
        entry_first_r[e] <= go_first_r;
        entry_len_r[e] <= peek_len_r;
      end
    end
  end

  // Every region's pending bit reads whether each entry still has rows to
  // land, so that is kept in flops, one set for each pipeline and group of
  // BUSY_REGIONS regions, from the next state of the entries as the blocks
  // above update them.
  localparam int BUSY_LOG = 5;
  localparam int BUSY_REGIONS = 1 << BUSY_LOG;
  localparam int BUSY_GROUPS = (REGIONS + BUSY_REGIONS - 1) / BUSY_REGIONS;

  logic [BURSTS-1:0] entry_busy_r  [TREES][BUSY_GROUPS];
  logic [BURSTS-1:0] entry_busy_nxt[TREES][BUSY_GROUPS];

  always_comb begin
    for (int e = 0; e < BURSTS; e++) begin
      logic allocate;
      logic valid_nxt;
      logic [COUNT_W-1:0] remaining_nxt;
      logic [TREE_W-1:0] pipeline_nxt;
      logic [REGION_W-1:0] region_nxt;
      allocate = aw_handshake && allocate_ptr_r == TAG_W'(e);
      if (allocate) begin
        valid_nxt = 1'b1;
        remaining_nxt = aw_accept ? go_rows_r : '0;
        pipeline_nxt = peek_pipeline;
        region_nxt = peek_region;
      end else begin
        valid_nxt = entry_valid_r[e] && !(response_load && response_ptr_r == TAG_W'(e));
        remaining_nxt = entry_remaining_r[e] - landed_count[e] -
            COUNT_W'(row_discard && current == TAG_W'(e));
        pipeline_nxt = entry_pipeline_r[e];
        region_nxt = entry_region_r[e];
      end
      for (int p = 0; p < TREES; p++) begin
        for (int g = 0; g < BUSY_GROUPS; g++) begin
          entry_busy_nxt[p][g][e] = valid_nxt && remaining_nxt != '0 &&
              pipeline_nxt == TREE_W'(p) && 32'(region_nxt) >> BUSY_LOG == g;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < TREES; p++) begin
      for (int g = 0; g < BUSY_GROUPS; g++) begin
        if (!i_rst_n) entry_busy_r[p][g] <= '0;
        else entry_busy_r[p][g] <= entry_busy_nxt[p][g];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      allocate_ptr_r <= '0;
      response_ptr_r <= '0;
      bvalid_r <= 1'b0;
      bid_r <= '0;
      bresp_r <= RESP_OKAY;
      image_error_r <= 1'b0;
    end else begin
      if (aw_handshake) begin
        allocate_ptr_r <= allocate_ptr_r + TAG_W'(1);
      end
      if (response_load) begin
        response_ptr_r <= response_ptr_r + TAG_W'(1);
        bvalid_r <= 1'b1;
        bid_r <= entry_id_r[response_ptr_r];
        if (entry_resp_r[response_ptr_r] != RESP_OKAY) begin
          bresp_r <= entry_resp_r[response_ptr_r];
        end else begin
          bresp_r <= entry_strobe_error_r[response_ptr_r] ? RESP_SLVERR : RESP_OKAY;
        end
      end else if (i_img_bready) begin
        bvalid_r <= 1'b0;
      end
      image_error_r <= bvalid_r && i_img_bready && bresp_r != RESP_OKAY;
    end
  end

  assign o_img_bvalid = bvalid_r;
  assign o_img_bid = bid_r;
  assign o_img_bresp = bresp_r;
  assign o_image_error = image_error_r;

  // regions with rows not yet landed, counting the burst whose AWREADY is high in this cycle
  // AWVALID must already be high then, so it is left out to keep the port off this path
  logic taking;
  assign taking = go_r && go_resp_r == RESP_OKAY;

  always_comb begin
    for (int p = 0; p < TREES; p++) begin
      for (int r = 0; r < REGIONS; r++) begin
        o_pending[p][r] = taking && peek_select_r[p][r];
        for (int e = 0; e < BURSTS; e++) begin
          if (entry_busy_r[p][r>>BUSY_LOG][e] && entry_region_r[e] == REGION_W'(r)) begin
            o_pending[p][r] = 1'b1;
          end
        end
      end
    end
  end

  // an address held on a draining region keeps that region pending for commits
  // from the cycle the region turns FREE until its handshake, so a commit
  // evaluated in between is refused rather than the held write
  logic held_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= 1'b0;
    end else begin
      held_r <= peek_valid_r && !aw_handshake && (held_r || peek_held);
    end
  end

  // A commit reads only the region that each tree names, so the entries are
  // compared with that region rather than decoded for every region and then
  // selected, which missed the clock at 128 regions.
  always_comb begin
    for (int p = 0; p < TREES; p++) begin
      logic [REGION_W-1:0] region;
      logic [BURSTS-1:0] busy;
      logic peek_hit;
      logic entry_hit;
      region = i_query_region[p];
      busy   = '0;
      for (int g = 0; g < BUSY_GROUPS; g++) begin
        if (32'(region) >> BUSY_LOG == g) begin
          busy = entry_busy_r[p][g];
        end
      end

      peek_hit  = |(i_query_select[p] & peek_select_r[p]);

      entry_hit = 1'b0;
      for (int e = 0; e < BURSTS; e++) begin
        if (busy[e] && entry_region_r[e] == region) begin
          entry_hit = 1'b1;
        end
      end

      o_query_pending[p] = {1'b0, region} < (REGION_W + 1)'(REGIONS) &&
          ((taking || held_r) && peek_hit || entry_hit);
    end
  end

  // pending rows of the selected region
  logic [  COUNT_W-1:0] pending_term[BURSTS];
  logic [PENDING_W-1:0] pending_sum;

  always_comb begin
    for (int e = 0; e < BURSTS; e++) begin
      pending_term[e] = '0;
      if (entry_valid_r[e] && entry_pipeline_r[e] == i_region_pipeline &&
          entry_region_r[e] == i_region_index) begin
        pending_term[e] = entry_remaining_r[e];
      end
    end
  end

  // The counts are masked before they are added, so that synthesis builds one
  // adder tree instead of a chain of selects behind the region compare.
  always_comb begin
    pending_sum = '0;
    for (int e = 0; e < BURSTS; e++) begin
      pending_sum = pending_sum + PENDING_W'(pending_term[e]);
    end
  end

  assign o_region_pending = 16'(pending_sum);

  // reads are refused beat by beat
  logic r_active_r;
  logic [IMG_ID_W-1:0] rid_r;
  logic [7:0] r_left_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      r_active_r <= 1'b0;
      rid_r <= '0;
      r_left_r <= '0;
    end else if (!r_active_r) begin
      if (i_img_arvalid && i_init_done) begin
        r_active_r <= 1'b1;
        rid_r <= i_img_arid;
        r_left_r <= i_img_arlen;
      end
    end else if (i_img_rready) begin
      if (r_left_r == '0) begin
        r_active_r <= 1'b0;
      end else begin
        r_left_r <= r_left_r - 8'd1;
      end
    end
  end

  assign o_img_arready = i_rst_n && i_init_done && !r_active_r;
  assign o_img_rvalid = r_active_r;
  assign o_img_rid = rid_r;
  assign o_img_rdata = '0;
  assign o_img_rresp = RESP_SLVERR;
  assign o_img_rlast = r_left_r == '0;

  assign o_idle = !peek_valid_r && entry_valid_r == '0 && !bvalid_r && !r_active_r;

  logic unused_sideband;
  assign unused_sideband = ^{i_img_awlock, i_img_awcache, i_img_awprot, i_img_awqos, i_img_araddr,
                             i_img_arsize, i_img_arburst, i_img_arlock, i_img_arcache,
                             i_img_arprot, i_img_arqos};

`ifndef SYNTHESIS
  // handshake rules on the channels
  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_img_awvalid && !o_img_awready |=> i_img_awvalid &&
      $stable(
      {i_img_awid, i_img_awaddr, i_img_awlen, i_img_awsize, i_img_awburst}
  ));

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_img_arvalid && !o_img_arready |=> i_img_arvalid && $stable(
      {i_img_arid, i_img_arlen}
  ));

  a_b_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_img_bvalid && !i_img_bready |=> o_img_bvalid && $stable(
      {o_img_bid, o_img_bresp}
  ));

  a_r_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && o_img_rvalid && !i_img_rready |=> o_img_rvalid &&
      $stable(
      {o_img_rid, o_img_rresp, o_img_rlast}
  ));

  a_peek_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) peek_valid_r |-> i_img_awvalid);

  // the one-hot region select names the region of a peeked burst; the address
  // bus may be unknown while no burst is offered
  logic [TREES-1:0][REGIONS-1:0] peek_select_check;

  always_comb begin
    for (int p = 0; p < TREES; p++) begin
      for (int r = 0; r < REGIONS; r++) begin
        peek_select_check[p][r] = peek_pipeline == TREE_W'(p) && peek_region == REGION_W'(r);
      end
    end
  end

  // the busy flops follow the entries
  for (genvar p = 0; p < TREES; p++) begin : g_busy_check
    for (genvar g = 0; g < BUSY_GROUPS; g++) begin : g_group
      for (genvar e = 0; e < BURSTS; e++) begin : g_entry
        a_entry_busy :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            entry_busy_r[p][g][e] == (entry_valid_r[e] && entry_remaining_r[e] != '0 &&
            entry_pipeline_r[e] == TREE_W'(p) && 32'(entry_region_r[e]) >> BUSY_LOG == g));
      end
    end
  end

  a_peek_select :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      peek_valid_r |-> peek_select_r == peek_select_check);

  // rows are sent, land and stay pending only in free regions
  logic landing_busy_region;
  logic pending_busy_region;
  logic sending_busy_region;
  logic underflow;
  always_comb begin
    landing_busy_region = 1'b0;
    pending_busy_region = 1'b0;
    sending_busy_region = 1'b0;
    underflow = 1'b0;
    for (int e = 0; e < BURSTS; e++) begin
      for (int p = 0; p < TREES; p++) begin
        for (int r = 0; r < REGIONS; r++) begin
          if (entry_pipeline_r[e] == TREE_W'(p) && entry_region_r[e] == REGION_W'(r) &&
              i_state[p][r] != REGION_FREE) begin
            if (landed_count[e] != '0) begin
              landing_busy_region = 1'b1;
            end
            if (entry_valid_r[e] && entry_remaining_r[e] != '0) begin
              pending_busy_region = 1'b1;
            end
            if (o_row.valid && i_row_ready && o_row.tag == TAG_W'(e)) begin
              sending_busy_region = 1'b1;
            end
          end
        end
      end
      if (landed_count[e] != '0 && !entry_valid_r[e]) begin
        underflow = 1'b1;
      end
      if ({1'b0, landed_count[e]} + (COUNT_W + 1)'(row_discard && current == TAG_W'(e)) >
          {1'b0, entry_remaining_r[e]}) begin
        underflow = 1'b1;
      end
    end
  end

  a_sending_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !sending_busy_region);

  a_pending_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !pending_busy_region);

  a_landing_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !landing_busy_region);

  a_pending_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !underflow);

  // every accepted address gets exactly one response
  int outstanding;
  int outstanding_expected;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding + int'(aw_handshake) - int'(o_img_bvalid && i_img_bready);
    end
  end

  always_comb begin
    outstanding_expected = int'(bvalid_r);
    for (int e = 0; e < BURSTS; e++) begin
      outstanding_expected = outstanding_expected + int'(entry_valid_r[e]);
    end
  end

  a_response_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) outstanding == outstanding_expected);
`endif

endmodule
