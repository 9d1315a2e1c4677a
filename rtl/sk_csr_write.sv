module sk_csr_write
  import sk_pkg::*;
  import sk_csr_pkg::*;
#(
    parameter int PROFILES = 16,
    parameter int TREES = 4,
    parameter int RULES = 32768,
    parameter int SPILL = 64,
    parameter int ROUTE_TABLES = 4
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [CSR_ADDR_W-1:0] i_csr_awaddr,
    input  logic                  i_csr_awvalid,
    output logic                  o_csr_awready,
    input  logic [          31:0] i_csr_wdata,
    input  logic [           3:0] i_csr_wstrb,
    input  logic                  i_csr_wvalid,
    output logic                  o_csr_wready,
    output logic [           1:0] o_csr_bresp,
    output logic                  o_csr_bvalid,
    input  logic                  i_csr_bready,

    input logic        i_region_selected,
    input commit_rsp_t i_commit_rsp,
    input logic        i_bounds_done,
    input logic        i_bounds_ok,
    input logic        i_spill_load_ok,
    input logic        i_snap_busy,
    input logic        i_meter_done,
    input logic        i_meter_error,
    input logic        i_apply_ready,

    output logic                  o_fire,
    output logic                  o_done,
    output reg_e                  o_reg,
    output logic [CSR_WORD_W-1:0] o_word,
    output logic [          31:0] o_data,
    output logic                  o_commit_start,
    output logic                  o_bounds_start,
    output logic                  o_load_start,
    output logic                  o_commit_done,
    output logic                  o_commit_refused,
    output logic                  o_snap,
    output logic                  o_meter_start,
    output logic                  o_apply
);

  localparam int DATA_W = 32;
  localparam int STROBE_W = DATA_W / 8;
  localparam int RESP_W = 2;
  localparam int TREE_LSB = 8;
  localparam int METER_OP_LSB = 16;
  localparam logic [1:0] METER_OP_UNUSED = 2'd3;

  function automatic logic profile_in_range(logic [PROFILE_W-1:0] profile);
    return 32'(profile) < PROFILES;
  endfunction

  function automatic logic table_in_range(logic [ROUTE_TABLE_W-1:0] route_table);
    return 32'(route_table) < ROUTE_TABLES;
  endfunction

  // a disabled family may name any table
  function automatic logic select_in_range(route_select_t select);
    return (!select.ipv4_enable || table_in_range(select.ipv4_table)) &&
        (!select.ipv6_enable || table_in_range(select.ipv6_table));
  endfunction

  // byte offsets are dropped
  logic unused_offset;
  assign unused_offset = ^i_csr_awaddr[CSR_WORD_LSB-1:0];

  logic bvalid_r;
  logic [RESP_W-1:0] bresp_r;
  logic commit_wait_r;
  logic bounds_wait_r;
  logic stats_wait_r;
  logic meter_wait_r;
  logic apply_wait_r;

  // write taken at the handshake, decoded in the next cycle
  logic write_valid_r;
  logic [CSR_WORD_W-1:0] write_word_r;
  logic [DATA_W-1:0] write_data_r;
  logic [STROBE_W-1:0] write_strobe_r;

  logic write_slot_free;
  logic write_fire;
  reg_e write_reg;
  logic write_full;
  logic commit_wait;
  logic bounds_wait;
  logic stats_wait;
  logic meter_wait;
  logic apply_wait;
  logic commit_done;
  logic commit_refused;
  logic [RESP_W-1:0] commit_resp;

  // write decode
  logic write_accept;
  logic [RESP_W-1:0] write_resp;
  logic write_immediate;

  assign write_reg  = decode(write_word_r);
  assign write_full = write_strobe_r == {STROBE_W{1'b1}};

  always_comb begin
    write_accept = 1'b0;
    write_resp = RESP_OKAY;
    write_immediate = 1'b1;
    if (write_reg == REG_NONE) begin
      write_resp = RESP_DECERR;
    end else if (read_only(write_reg) || !write_full) begin
      write_resp = RESP_SLVERR;
    end else begin
      unique case (write_reg)
        REG_COMMIT: begin
          write_accept = 1'b1;
          write_immediate = 1'b0;
        end
        REG_REGION_BOUNDS: begin
          write_accept = i_region_selected;
          write_immediate = !i_region_selected;
          write_resp = i_region_selected ? RESP_OKAY : RESP_SLVERR;
        end
        REG_SPILL_LOAD: begin
          write_accept = 1'b1;
          write_immediate = 1'b0;
        end
        REG_DESC_WRITE: begin
          if (write_data_r[CSR_ROUTE_FORM]) begin
            write_accept = table_in_range(write_data_r[CSR_ROUTE_TABLE_LSB+:ROUTE_TABLE_W]);
          end else begin
            write_accept = profile_in_range(write_data_r[PROFILE_W-1:0]) &&
                32'(write_data_r[TREE_LSB+:TREE_W]) < TREES;
          end
          write_resp = write_accept ? RESP_OKAY : RESP_SLVERR;
        end
        REG_SPILL_DISARM: begin
          write_accept = 32'(write_data_r[SPILL_INDEX_W-1:0]) < SPILL;
          write_resp   = write_accept ? RESP_OKAY : RESP_SLVERR;
        end
        REG_DEFAULT_ACTION: begin
          write_accept = profile_in_range(write_word_r[PROFILE_W-1:0]);
          write_resp   = write_accept ? RESP_OKAY : RESP_SLVERR;
        end
        REG_ROUTE_SELECT: begin
          write_accept = profile_in_range(write_word_r[PROFILE_W-1:0]) &&
              select_in_range(select_from_word(write_data_r));
          write_resp = write_accept ? RESP_OKAY : RESP_SLVERR;
        end
        REG_DEFAULT_NEXT_HOP: begin
          write_accept = profile_in_range(write_word_r[PROFILE_W-1:0]);
          write_resp   = write_accept ? RESP_OKAY : RESP_SLVERR;
        end
        REG_STATS_CMD: begin
          write_accept = 32'(write_data_r[RULE_ID_W-1:0]) < RULES;
          write_immediate = !write_accept;
          write_resp = write_accept ? RESP_OKAY : RESP_SLVERR;
        end
        REG_METER_CMD: begin
          write_accept = 32'(write_data_r[RULE_ID_W-1:0]) < RULES &&
              write_data_r[METER_OP_LSB+:$bits(meter_op_e)] != METER_OP_UNUSED;
          write_immediate = !write_accept;
          write_resp = write_accept ? RESP_OKAY : RESP_SLVERR;
        end
        REG_METER_APPLY: begin
          write_accept = 1'b1;
          write_immediate = 1'b0;
        end
        default: write_accept = 1'b1;
      endcase
    end
  end

  // the decoded write executes in the cycle after its handshake, every time
  logic write_done;
  logic write_response;
  logic commit_start;
  logic bounds_start;
  logic load_start;
  logic stats_start;
  logic meter_start;
  logic apply_start;

  assign write_done = write_valid_r && write_accept;
  assign write_response = write_valid_r && write_immediate;
  assign commit_start = write_done && write_reg == REG_COMMIT;
  assign bounds_start = write_done && write_reg == REG_REGION_BOUNDS;
  assign load_start = write_done && write_reg == REG_SPILL_LOAD;
  assign stats_start = write_done && write_reg == REG_STATS_CMD;
  assign meter_start = write_done && write_reg == REG_METER_CMD;
  assign apply_start = write_done && write_reg == REG_METER_APPLY;

  // a command in the decode cycle already counts as waiting
  assign commit_wait = commit_wait_r || commit_start;
  assign bounds_wait = bounds_wait_r || bounds_start;
  assign stats_wait = stats_wait_r || stats_start;
  assign meter_wait = meter_wait_r || meter_start;
  assign apply_wait = apply_wait_r || apply_start;

  // The apply pulse leaves flops, so that it reaches the meter's profile
  // registers without the decode ahead of it.
  assign o_apply = apply_wait_r && i_apply_ready;

  // A snapshot command waits here while the previous one is still running, so
  // later writes queue behind it and execute in order.
  assign o_snap = stats_wait && !i_snap_busy;

  // commit response, offered in the cycle it arrives
  assign commit_done = commit_wait && i_commit_rsp.valid;
  assign commit_refused = commit_done && i_commit_rsp.code != COMMIT_OK;
  assign commit_resp = commit_refused ? RESP_SLVERR : RESP_OKAY;

  logic b_pending;
  assign b_pending = bvalid_r || write_response;

  assign o_csr_bvalid = i_rst_n && (b_pending || commit_done);
  assign o_csr_bresp = commit_done ? commit_resp : write_response ? write_resp : bresp_r;

  // write handshake, AW and W together, only when the decode cycle cannot stall
  assign write_slot_free = !commit_wait && !bounds_wait && !load_start && !stats_wait &&
      !meter_wait && !apply_wait && (!b_pending || i_csr_bready);
  assign o_csr_awready = i_rst_n && i_csr_awvalid && i_csr_wvalid && write_slot_free;
  assign o_csr_wready = o_csr_awready;
  assign write_fire = o_csr_awready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) write_valid_r <= 1'b0;
    else write_valid_r <= write_fire;
  end

  // reset as well, so the commands taken from these are known from reset on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_word_r   <= '0;
      write_data_r   <= '0;
      write_strobe_r <= '0;
    end else if (write_fire) begin
      write_word_r   <= i_csr_awaddr[CSR_ADDR_W-1:CSR_WORD_LSB];
      write_data_r   <= i_csr_wdata;
      write_strobe_r <= i_csr_wstrb;
    end
  end

  // response state
  logic bvalid_nxt;
  logic [RESP_W-1:0] bresp_nxt;
  logic commit_wait_nxt;
  logic bounds_wait_nxt;
  logic stats_wait_nxt;
  logic meter_wait_nxt;
  logic apply_wait_nxt;

  always_comb begin
    bvalid_nxt = (b_pending || commit_done) && !i_csr_bready;
    bresp_nxt = o_csr_bresp;
    commit_wait_nxt = commit_wait && !i_commit_rsp.valid;
    bounds_wait_nxt = bounds_wait && !i_bounds_done;
    stats_wait_nxt = stats_wait && i_snap_busy;
    meter_wait_nxt = meter_wait && !i_meter_done;
    apply_wait_nxt = apply_wait && !o_apply;

    if (bounds_wait && i_bounds_done) begin
      bvalid_nxt = 1'b1;
      bresp_nxt  = i_bounds_ok ? RESP_OKAY : RESP_SLVERR;
    end

    // the spill bank answers a load in the cycle it sees it
    if (load_start) begin
      bvalid_nxt = 1'b1;
      bresp_nxt  = i_spill_load_ok ? RESP_OKAY : RESP_SLVERR;
    end

    if (o_snap) begin
      bvalid_nxt = 1'b1;
      bresp_nxt  = RESP_OKAY;
    end

    // a meter command answers one cycle after it executes, an apply with its pulse
    if (meter_wait && i_meter_done) begin
      bvalid_nxt = 1'b1;
      bresp_nxt  = i_meter_error ? RESP_SLVERR : RESP_OKAY;
    end

    if (o_apply) begin
      bvalid_nxt = 1'b1;
      bresp_nxt  = RESP_OKAY;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
      bresp_r <= RESP_OKAY;
      commit_wait_r <= 1'b0;
      bounds_wait_r <= 1'b0;
      stats_wait_r <= 1'b0;
      meter_wait_r <= 1'b0;
      apply_wait_r <= 1'b0;
    end else begin
      bvalid_r <= bvalid_nxt;
      bresp_r <= bresp_nxt;
      commit_wait_r <= commit_wait_nxt;
      bounds_wait_r <= bounds_wait_nxt;
      stats_wait_r <= stats_wait_nxt;
      meter_wait_r <= meter_wait_nxt;
      apply_wait_r <= apply_wait_nxt;
    end
  end

  assign o_fire = write_fire;
  assign o_done = write_done;
  assign o_reg = write_reg;
  assign o_word = write_word_r;
  assign o_data = write_data_r;
  assign o_commit_start = commit_start;
  assign o_bounds_start = bounds_start;
  assign o_load_start = load_start;
  assign o_commit_done = commit_done;
  assign o_commit_refused = commit_refused;
  assign o_meter_start = meter_start;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_aw_w_together :
  assert property (o_csr_awready == o_csr_wready);

  a_b_held :
  assert property (i_rst_n && o_csr_bvalid && !i_csr_bready |=> o_csr_bvalid && $stable(
      o_csr_bresp
  ));

  a_one_b_outstanding :
  assert property ($onehot0(
      {b_pending, commit_wait, bounds_wait, load_start, stats_wait, meter_wait, apply_wait}
  ));

  a_decode_never_stalls :
  assert property (write_valid_r |-> !bvalid_r && !commit_wait_r && !bounds_wait_r &&
      !stats_wait_r && !meter_wait_r && !apply_wait_r);

  a_snap_waits :
  assert property (stats_wait |-> !o_csr_awready);

  a_snap_rule_held :
  assert property ($past(i_rst_n) && stats_wait_r |-> $stable(write_data_r));

  a_commit_rsp_expected :
  assert property (i_commit_rsp.valid |-> commit_wait_r);

  a_bounds_done_expected :
  assert property (i_bounds_done |-> bounds_wait_r);

  // meter commands and applies hold every later write
  a_meter_waits :
  assert property (meter_wait || apply_wait |-> !o_csr_awready);

  a_meter_data_held :
  assert property ($past(i_rst_n) && (meter_wait_r || apply_wait_r) |-> $stable(write_data_r));

  a_meter_done_expected :
  assert property (i_meter_done |-> meter_wait_r);

  a_apply_b_next :
  assert property (i_rst_n && o_apply |=> o_csr_bvalid && o_csr_bresp == RESP_OKAY);

  a_apply_once :
  assert property (i_rst_n && o_apply |=> !apply_wait_r);

  // commits, with B at most 8 cycles after the handshake
  a_commit_b_in_time :
  assert property (i_rst_n && commit_start |-> ##[1:7] commit_done);
`endif

endmodule
