module sk_ingress
  import sk_pkg::*;
#(
    parameter int PROFILES = 16
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_key_tvalid,
    output logic              o_key_tready,
    input  logic  [KEY_W-1:0] i_key_tdata,
    input  logic              i_init_done,
    input  logic              i_res_pop,
    output line_t             o_line,
    output logic              o_key_accepted
);

  localparam int CREDIT_W = $clog2(RESULT_FIFO_DEPTH + 1);
  localparam logic [CREDIT_W-1:0] CREDIT_MAX = CREDIT_W'(CREDIT_LIMIT);
  localparam logic [15:0] IPV4_MAPPED_PREFIX = 16'hffff;
  localparam int IPV4_W = 32;

  logic [SLOT_W-1:0] slot_r;
  logic [CREDIT_W-1:0] credit_r;
  logic [CREDIT_W-1:0] credit_nxt;
  logic accept;

  logic valid1_r;
  key_t key1_r;
  key_t key_normal;
  logic bad_key;
  logic valid2_r;
  logic bad_key2_r;
  key_t key2_r;

  // admission
  assign o_key_tready = i_rst_n && i_init_done && (slot_r != SLOT_W'(IDLE_SLOT)) &&
      (credit_r <= CREDIT_MAX);
  assign accept = i_key_tvalid && o_key_tready;

  always_comb begin
    credit_nxt = credit_r;
    if (accept && !i_res_pop) credit_nxt = credit_r + 1'b1;
    if (!accept && i_res_pop) credit_nxt = credit_r - 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      slot_r   <= '0;
      credit_r <= '0;
    end else begin
      slot_r   <= slot_r + 1'b1;
      credit_r <= credit_nxt;
    end
  end

  // stage 1 capture
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid1_r <= 1'b0;
    else valid1_r <= accept;
  end

  always_ff @(posedge i_clk) begin
    if (accept) key1_r <= key_t'(i_key_tdata);
  end

  // stage 1 normalize
  always_comb begin
    key_normal = key1_r;
    if (key1_r.ipv4) begin
      key_normal.src_addr = {
        {(ADDR_W - IPV4_W - $bits(IPV4_MAPPED_PREFIX)) {1'b0}},
        IPV4_MAPPED_PREFIX,
        key1_r.src_addr[IPV4_W-1:0]
      };
      key_normal.dst_addr = {
        {(ADDR_W - IPV4_W - $bits(IPV4_MAPPED_PREFIX)) {1'b0}},
        IPV4_MAPPED_PREFIX,
        key1_r.dst_addr[IPV4_W-1:0]
      };
    end
  end

  assign bad_key = 32'(key1_r.profile) >= PROFILES;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid2_r <= 1'b0;
    else valid2_r <= valid1_r;
  end

  always_ff @(posedge i_clk) begin
    if (valid1_r) begin
      bad_key2_r <= bad_key;
      key2_r <= key_normal;
    end
  end

  // root fields are filled by sk_root
  always_comb begin
    o_line = '0;
    o_line.valid = valid2_r;
    o_line.bad_key = bad_key2_r;
    o_line.key = key2_r;
  end

  assign o_key_accepted = valid1_r;

`ifndef SYNTHESIS
  logic [ADMIT_SLOTS-2:0] accept_window_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) accept_window_r <= '0;
    else accept_window_r <= {accept_window_r[ADMIT_SLOTS-3:0], accept};
  end

  a_seven_in_eight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $countones(
      {accept_window_r, accept}
  ) <= ADMIT_SLOTS - 1);

  a_credit_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDIT_MAX + 1'b1);

  a_pop_has_credit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_res_pop |-> credit_r != '0);

  a_no_accept_in_idle_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> slot_r != SLOT_W'(IDLE_SLOT));

  a_ready_needs_init :
  assert property (@(posedge i_clk) o_key_tready |-> i_rst_n && i_init_done);
`endif

endmodule
