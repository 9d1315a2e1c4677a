module sk_normalize
  import sk_pkg::*;
#(
    parameter int PROFILES = 16
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  lane_key_t i_key,
    output line_t     o_line
);

  localparam logic [15:0] IPV4_MAPPED_PREFIX = 16'hffff;
  localparam int IPV4_W = 32;

  key_t key_normal;
  logic bad_key;
  logic valid2_r;
  logic bad_key2_r;
  key_t key2_r;

  // ipv4 mapping
  always_comb begin
    key_normal = i_key.key;
    if (i_key.key.ipv4) begin
      key_normal.src_addr = {
        {(ADDR_W - IPV4_W - $bits(IPV4_MAPPED_PREFIX)) {1'b0}},
        IPV4_MAPPED_PREFIX,
        i_key.key.src_addr[IPV4_W-1:0]
      };
      key_normal.dst_addr = {
        {(ADDR_W - IPV4_W - $bits(IPV4_MAPPED_PREFIX)) {1'b0}},
        IPV4_MAPPED_PREFIX,
        i_key.key.dst_addr[IPV4_W-1:0]
      };
    end
  end

  assign bad_key = (32'(i_key.key.profile) >= PROFILES) || i_key.bad_keep;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) valid2_r <= 1'b0;
    else valid2_r <= i_key.valid;
  end

  always_ff @(posedge i_clk) begin
    if (i_key.valid) begin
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

`ifndef SYNTHESIS
  a_bad_keep_is_bad_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_key.valid && i_key.bad_keep |=> o_line.valid && o_line.bad_key);

  a_tag_as_received :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_key.valid |=> o_line.key.tag == $past(
      i_key.key.tag
  ));
`endif

endmodule
