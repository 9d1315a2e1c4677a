module sk_root
  import sk_pkg::*;
#(
    parameter int PROFILES = 16,
    parameter int TREES = 4
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // the root fields of the line are filled here
    // verilator lint_off UNUSEDSIGNAL
    input  line_t                          i_line,
    // verilator lint_on UNUSEDSIGNAL
    output line_t                          o_line,
    output descriptor_t                    o_desc          [MAX_TREES],
    output descriptor_t                    o_next_desc     [MAX_TREES],
    input  desc_write_t                    i_desc_write,
    input  default_write_t                 i_default_write,
    input  logic           [PROFILE_W-1:0] i_default_select,
    output action_t                        o_default_staged,
    input  fail_write_t                    i_fail_write,
    output action_t                        o_fail_action,
    input  commit_evt_t                    i_commit_point,
    input  commit_evt_t                    i_commit_apply,
    input  logic           [PROFILE_W-1:0] i_query_profile,
    output desc_state_t                    o_query_state   [MAX_TREES],
    output logic           [  EPOCH_W-1:0] o_root_epoch
);

  localparam int BANKS = 2;
  localparam int PROFILE_INDEX_W = (PROFILES > 1) ? $clog2(PROFILES) : 1;

  descriptor_t desc_r[PROFILES][TREES][BANKS];
  logic [BANKS-1:0] desc_valid_r[PROFILES][TREES];
  logic [TREES-1:0] arch_select_r[PROFILES];
  logic [TREES-1:0] root_select_r[PROFILES];
  logic [TREES-1:0] armed_r[PROFILES];
  action_t default_staged_r[PROFILES];
  action_t default_current_r[PROFILES];
  action_t fail_arch_r;
  action_t fail_root_r;
  logic fail_apply_r;
  logic [EPOCH_W-1:0] root_epoch_r;

  // profile and tree decode of the control inputs
  logic [TREES-1:0] desc_write_hit[PROFILES];
  logic [TREES-1:0] point_hit[PROFILES];
  logic [TREES-1:0] apply_hit[PROFILES];
  logic default_write_hit[PROFILES];
  logic default_apply_hit[PROFILES];

  always_comb begin
    for (int profile = 0; profile < PROFILES; profile++) begin
      for (int tree = 0; tree < TREES; tree++) begin
        desc_write_hit[profile][tree] = i_desc_write.valid &&
            32'(i_desc_write.profile) == profile && 32'(i_desc_write.tree) == tree;
        point_hit[profile][tree] = i_commit_point.valid &&
            32'(i_commit_point.profile) == profile && i_commit_point.tree_mask[tree];
        apply_hit[profile][tree] = i_commit_apply.valid &&
            32'(i_commit_apply.profile) == profile && i_commit_apply.tree_mask[tree];
      end
      default_write_hit[profile] = i_default_write.valid && 32'(i_default_write.profile) == profile;
      default_apply_hit[profile] = i_commit_apply.valid && 32'(i_commit_apply.profile) == profile;
    end
  end

  // descriptor banks, written only in the shadow bank
  always_ff @(posedge i_clk) begin
    for (int profile = 0; profile < PROFILES; profile++) begin
      for (int tree = 0; tree < TREES; tree++) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          if (desc_write_hit[profile][tree] && 32'(!arch_select_r[profile][tree]) == bank) begin
            desc_r[profile][tree][bank] <= i_desc_write.descriptor;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int profile = 0; profile < PROFILES; profile++) begin
      for (int tree = 0; tree < TREES; tree++) begin
        for (int bank = 0; bank < BANKS; bank++) begin
          if (!i_rst_n) begin
            desc_valid_r[profile][tree][bank] <= 1'b0;
          end else if (desc_write_hit[profile][tree] &&
                       32'(!arch_select_r[profile][tree]) == bank) begin
            desc_valid_r[profile][tree][bank] <= i_desc_write.descriptor.valid;
          end
        end
      end
    end
  end

  // select and armed bits
  always_ff @(posedge i_clk) begin
    for (int profile = 0; profile < PROFILES; profile++) begin
      if (!i_rst_n) begin
        arch_select_r[profile] <= '0;
        root_select_r[profile] <= '0;
        armed_r[profile] <= '0;
      end else begin
        arch_select_r[profile] <= arch_select_r[profile] ^ point_hit[profile];
        root_select_r[profile] <= (root_select_r[profile] & ~apply_hit[profile]) |
            (arch_select_r[profile] & apply_hit[profile]);
        armed_r[profile] <= (armed_r[profile] | desc_write_hit[profile]) & ~point_hit[profile];
      end
    end
  end

  // default actions
  always_ff @(posedge i_clk) begin
    for (int profile = 0; profile < PROFILES; profile++) begin
      if (!i_rst_n) begin
        default_staged_r[profile]  <= ACTION_RESET;
        default_current_r[profile] <= ACTION_RESET;
      end else begin
        if (default_write_hit[profile]) default_staged_r[profile] <= i_default_write.action;
        if (default_apply_hit[profile]) default_current_r[profile] <= default_staged_r[profile];
      end
    end
  end

  always_comb begin
    o_default_staged = ACTION_RESET;
    for (int profile = 0; profile < PROFILES; profile++) begin
      if (32'(i_default_select) == profile) o_default_staged = default_staged_r[profile];
    end
  end

  // fail action, root copy one cycle behind
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_arch_r  <= ACTION_RESET;
      fail_root_r  <= ACTION_RESET;
      fail_apply_r <= 1'b0;
    end else begin
      if (i_fail_write.valid) fail_arch_r <= i_fail_write.action;
      fail_apply_r <= i_fail_write.valid;
      if (fail_apply_r) fail_root_r <= fail_arch_r;
    end
  end

  assign o_fail_action = fail_arch_r;

  // epoch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) root_epoch_r <= '0;
    else if (i_commit_apply.valid) root_epoch_r <= i_commit_apply.epoch;
  end

  assign o_root_epoch = root_epoch_r;

  // register queries against the architectural select
  always_comb begin
    for (int tree = 0; tree < MAX_TREES; tree++) o_query_state[tree] = '0;
    for (int profile = 0; profile < PROFILES; profile++) begin
      for (int tree = 0; tree < TREES; tree++) begin
        if (32'(i_query_profile) == profile) begin
          o_query_state[tree].armed = armed_r[profile][tree];
          o_query_state[tree].shadow_valid =
              desc_valid_r[profile][tree][!arch_select_r[profile][tree]];
          o_query_state[tree].shadow_region =
              desc_r[profile][tree][!arch_select_r[profile][tree]].region;
          o_query_state[tree].active_valid =
              desc_valid_r[profile][tree][arch_select_r[profile][tree]];
          o_query_state[tree].active_region =
              desc_r[profile][tree][arch_select_r[profile][tree]].region;
        end
      end
    end
  end

  // root sample
  descriptor_t visible_desc[PROFILES][TREES];
  logic [PROFILE_INDEX_W-1:0] sample_profile;
  logic sample_lookup;

  always_comb begin
    for (int profile = 0; profile < PROFILES; profile++) begin
      for (int tree = 0; tree < TREES; tree++) begin
        visible_desc[profile][tree] = desc_r[profile][tree][root_select_r[profile][tree]];
        visible_desc[profile][tree].valid =
            desc_valid_r[profile][tree][root_select_r[profile][tree]];
      end
    end
  end

  // a bad key samples profile 0 to keep the index in range
  always_comb begin
    sample_profile = '0;
    for (int profile = 0; profile < PROFILES; profile++) begin
      if (32'(i_line.key.profile) == profile) sample_profile = PROFILE_INDEX_W'(profile);
    end
  end

  assign sample_lookup = i_line.valid && !i_line.bad_key;

  line_t sampled_line;
  logic line3_valid_r;
  line_t line3_r;
  logic [MAX_TREES-1:0] desc3_valid_r;
  descriptor_t desc3_r[MAX_TREES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) line3_valid_r <= 1'b0;
    else line3_valid_r <= i_line.valid;
  end

  always_comb begin
    sampled_line = i_line;
    sampled_line.epoch = root_epoch_r;
    sampled_line.default_action = default_current_r[sample_profile];
    sampled_line.fail_action = fail_root_r;
  end

  always_ff @(posedge i_clk) begin
    if (i_line.valid) line3_r <= sampled_line;
  end

  always_ff @(posedge i_clk) begin
    for (int tree = 0; tree < MAX_TREES; tree++) begin
      if (!i_rst_n || tree >= TREES) begin
        desc3_valid_r[tree] <= 1'b0;
      end else begin
        desc3_valid_r[tree] <= sample_lookup && visible_desc[sample_profile][tree].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int tree = 0; tree < MAX_TREES; tree++) begin
      if (tree >= TREES) begin
        desc3_r[tree] <= '0;
      end else if (sample_lookup) begin
        desc3_r[tree] <= visible_desc[sample_profile][tree];
      end
    end
  end

  // descriptors of the next cycle, for the cut-0 maintenance grants
  always_comb begin
    for (int tree = 0; tree < MAX_TREES; tree++) begin
      o_next_desc[tree] = '0;
      if (tree < TREES) begin
        o_next_desc[tree] = visible_desc[sample_profile][tree];
        o_next_desc[tree].valid = sample_lookup && visible_desc[sample_profile][tree].valid;
      end
    end
  end

  always_comb begin
    o_line = line3_r;
    o_line.valid = line3_valid_r;
    for (int tree = 0; tree < MAX_TREES; tree++) begin
      o_desc[tree] = desc3_r[tree];
      o_desc[tree].valid = desc3_valid_r[tree];
    end
  end

`ifndef SYNTHESIS
  a_apply_follows_point :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit_apply == $past(i_commit_point));

  a_fail_write_lags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n, 2
  ) && $past(
      i_fail_write.valid, 2
  ) |-> fail_root_r == $past(
      i_fail_write.action, 2
  ));

  // reference select bits kept from the commit points alone
  logic [TREES-1:0] reference_select_r [PROFILES];
  logic [TREES-1:0] reference_delayed_r[PROFILES];

  always_ff @(posedge i_clk) begin
    for (int profile = 0; profile < PROFILES; profile++) begin
      if (!i_rst_n) begin
        reference_select_r[profile]  <= '0;
        reference_delayed_r[profile] <= '0;
      end else begin
        if (i_commit_point.valid && 32'(i_commit_point.profile) == profile) begin
          reference_select_r[profile] <=
              reference_select_r[profile] ^ i_commit_point.tree_mask[TREES-1:0];
        end
        reference_delayed_r[profile] <= reference_select_r[profile];
      end
    end
  end

  // a key sampled in cycle s was accepted in s - 2 and sees every commit point up to it
  for (genvar profile = 0; profile < PROFILES; profile++) begin : g_version_check
    a_sample_version :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        root_select_r[profile] == reference_delayed_r[profile]);

    a_no_write_to_visible_bank :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (desc_write_hit[profile] & ~(arch_select_r[profile] ^ root_select_r[profile])) ==
        desc_write_hit[profile]);
  end

  for (genvar tree = 0; tree < MAX_TREES; tree++) begin : g_desc_check
    a_desc_with_key :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_desc[tree].valid |-> o_line.valid && !o_line.bad_key);
  end
`endif

endmodule
