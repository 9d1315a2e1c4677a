module sk_rule_match
  import sk_pkg::*;
(
    // the profile, tag and ipv4 flag of the key and the rule's order fields are not compared
    // verilator lint_off UNUSEDSIGNAL
    input  key_t  i_key,
    input  rule_t i_rule,
    // verilator lint_on UNUSEDSIGNAL
    output logic  o_match
);

  // a length of 128 or more shifts out every set bit, so the whole address is compared
  function automatic logic prefix_match(logic [ADDR_W-1:0] address, logic [ADDR_W-1:0] value,
                                        logic [7:0] length);
    logic [ADDR_W-1:0] mask;
    mask = ~({ADDR_W{1'b1}} >> length);
    return ((address ^ value) & mask) == '0;
  endfunction

  logic src_match;
  logic dst_match;
  logic src_port_match;
  logic dst_port_match;
  logic length_match;
  logic proto_match;
  logic vlan_match;
  logic dscp_match;
  logic flags_match;
  logic ingress_match;

  // prefixes
  assign src_match = prefix_match(i_key.src_addr, i_rule.src_value, i_rule.src_len);
  assign dst_match = prefix_match(i_key.dst_addr, i_rule.dst_value, i_rule.dst_len);

  // ranges
  assign src_port_match = (i_key.src_port >= i_rule.src_port_lo) &&
      (i_key.src_port <= i_rule.src_port_hi);
  assign dst_port_match = (i_key.dst_port >= i_rule.dst_port_lo) &&
      (i_key.dst_port <= i_rule.dst_port_hi);
  assign length_match = (i_key.frame_length >= i_rule.length_lo) &&
      (i_key.frame_length <= i_rule.length_hi);

  // masked fields
  assign proto_match = ((i_key.protocol ^ i_rule.proto_value) & i_rule.proto_mask) == '0;
  assign vlan_match = ((i_key.vlan ^ i_rule.vlan_value) & i_rule.vlan_mask) == '0;
  assign dscp_match = ((i_key.dscp ^ i_rule.dscp_value) & i_rule.dscp_mask) == '0;
  assign flags_match = ((i_key.tcp_flags ^ i_rule.flags_value) & i_rule.flags_mask) == '0;
  assign ingress_match = ((i_key.ingress_port ^ i_rule.ingress_value) & i_rule.ingress_mask) == '0;

  assign o_match = src_match && dst_match && src_port_match && dst_port_match && length_match &&
      proto_match && vlan_match && dscp_match && flags_match && ingress_match;

endmodule
