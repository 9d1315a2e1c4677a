module sk_root
  import sk_pkg::*;
#(
    parameter int PROFILES = 16,
    parameter int TREES = 4,
    parameter int ROUTE_TABLES = 4,
    parameter int LANES = 1
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // the root fields of the line are filled here
    // verilator lint_off UNUSEDSIGNAL
    input  line_t                                i_line               [    LANES],
    // verilator lint_on UNUSEDSIGNAL
    output line_t                                o_line               [    LANES],
    output descriptor_t                          o_desc               [    LANES][MAX_TREES],
    output logic                                 o_next_cut0          [    LANES][MAX_TREES],
    input  desc_write_t                          i_desc_write,
    input  default_write_t                       i_default_write,
    input  logic                [ PROFILE_W-1:0] i_default_select,
    output action_t                              o_default_staged,
    input  route_select_write_t                  i_route_select_write,
    input  next_hop_write_t                      i_next_hop_write,
    output route_select_t                        o_route_select_staged,
    output logic                [NEXT_HOP_W-1:0] o_next_hop_staged,
    input  fail_write_t                          i_fail_write,
    output action_t                              o_fail_action,
    input  fail_hop_write_t                      i_fail_hop_write,
    output logic                [NEXT_HOP_W-1:0] o_fail_next_hop,
    input  commit_evt_t                          i_commit_point,
    input  commit_evt_t                          i_commit_apply,
    input  commit_query_t                        i_query,
    output desc_state_t                          o_query_state        [MAX_TREES],
    output logic                                 o_query_route_enabled,
    output logic                [   EPOCH_W-1:0] o_root_epoch
);

  localparam int PROFILE_INDEX_W = (PROFILES > 1) ? $clog2(PROFILES) : 1;
  localparam int LAST_TREE = TREES - 1;

  if (LANES < 1 || LANES > 2) begin : g_bad_lanes
    $error("LANES must be 1 or 2");
  end

  action_t default_staged_r[PROFILES];
  action_t default_current_r[PROFILES];
  action_t fail_arch_r;
  action_t fail_root_r;
  logic fail_apply_r;
  logic [EPOCH_W-1:0] root_epoch_r;

  // per-profile route state
  route_select_t route_staged_r[PROFILES];
  route_select_t route_current_r[PROFILES];
  logic [ROUTE_TABLES-1:0] ipv4_tables_r[PROFILES];
  logic [ROUTE_TABLES-1:0] ipv6_tables_r[PROFILES];
  logic [NEXT_HOP_W-1:0] hop_staged_r[PROFILES];
  logic [NEXT_HOP_W-1:0] hop_current_r[PROFILES];
  logic [NEXT_HOP_W-1:0] fail_hop_arch_r;
  logic [NEXT_HOP_W-1:0] fail_hop_root_r;
  logic fail_hop_apply_r;

  // profile and tree decode of the control inputs
  logic [TREES-1:0] desc_write_hit[PROFILES];
  logic [TREES-1:0] point_hit[PROFILES];
  logic [TREES-1:0] apply_hit[PROFILES];
  logic default_write_hit[PROFILES];
  logic default_apply_hit[PROFILES];
  logic route_select_write_hit[PROFILES];
  logic next_hop_write_hit[PROFILES];

  always_comb begin
    for (int profile = 0; profile < PROFILES; profile++) begin
      for (int tree = 0; tree < TREES; tree++) begin
        desc_write_hit[profile][tree] = i_desc_write.valid && !i_desc_write.route &&
            32'(i_desc_write.profile) == profile && 32'(i_desc_write.tree) == tree;
        point_hit[profile][tree] = i_commit_point.valid &&
            32'(i_commit_point.profile) == profile && i_commit_point.tree_mask[tree];
        apply_hit[profile][tree] = i_commit_apply.valid &&
            32'(i_commit_apply.profile) == profile && i_commit_apply.tree_mask[tree];
      end
      default_write_hit[profile] = i_default_write.valid && 32'(i_default_write.profile) == profile;
      default_apply_hit[profile] = i_commit_apply.valid && !i_commit_apply.route &&
          32'(i_commit_apply.profile) == profile;
      route_select_write_hit[profile] = i_route_select_write.valid &&
          32'(i_route_select_write.profile) == profile;
      next_hop_write_hit[profile] = i_next_hop_write.valid &&
          32'(i_next_hop_write.profile) == profile;
    end
  end

  // table decode
  logic [ROUTE_TABLES-1:0] route_write_hit;
  logic [ROUTE_TABLES-1:0] route_point_hit;
  logic [ROUTE_TABLES-1:0] route_apply_hit;

  always_comb begin
    for (int table_index = 0; table_index < ROUTE_TABLES; table_index++) begin
      route_write_hit[table_index] = i_desc_write.valid && i_desc_write.route &&
          32'(i_desc_write.route_table) == table_index;
      route_point_hit[table_index] = i_commit_point.valid && i_commit_point.route &&
          32'(i_commit_point.route_table) == table_index;
      route_apply_hit[table_index] = i_commit_apply.valid && i_commit_apply.route &&
          32'(i_commit_apply.route_table) == table_index;
    end
  end

  // descriptor banks of the trees, one entry for each profile and tree
  localparam int TREE_ENTRIES = PROFILES * TREES;

  logic [TREE_ENTRIES-1:0] tree_write;
  logic [TREE_ENTRIES-1:0] tree_point;
  logic [TREE_ENTRIES-1:0] tree_apply;
  logic [TREE_ENTRIES-1:0] tree_arch_select;
  logic [TREE_ENTRIES-1:0] tree_root_select;
  desc_state_t tree_state[TREE_ENTRIES];
  descriptor_t tree_visible[TREE_ENTRIES];

  always_comb begin
    for (int profile = 0; profile < PROFILES; profile++) begin
      for (int tree = 0; tree < TREES; tree++) begin
        tree_write[profile*TREES+tree] = desc_write_hit[profile][tree];
        tree_point[profile*TREES+tree] = point_hit[profile][tree];
        tree_apply[profile*TREES+tree] = apply_hit[profile][tree];
      end
    end
  end

  sk_desc_bank #(
      .ENTRIES(TREE_ENTRIES)
  ) u_tree_bank (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_write      (tree_write),
      .i_descriptor (i_desc_write.descriptor),
      .i_point      (tree_point),
      .i_apply      (tree_apply),
      .o_arch_select(tree_arch_select),
      .o_root_select(tree_root_select),
      .o_state      (tree_state),
      .o_visible    (tree_visible)
  );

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

  // descriptor banks of the route tables
  logic [ROUTE_TABLES-1:0] route_arch_select;
  logic [ROUTE_TABLES-1:0] route_root_select;
  desc_state_t route_state[ROUTE_TABLES];
  descriptor_t route_visible[ROUTE_TABLES];

  sk_desc_bank #(
      .ENTRIES(ROUTE_TABLES)
  ) u_route_bank (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_write      (route_write_hit),
      .i_descriptor (i_desc_write.descriptor),
      .i_point      (route_point_hit),
      .i_apply      (route_apply_hit),
      .o_arch_select(route_arch_select),
      .o_root_select(route_root_select),
      .o_state      (route_state),
      .o_visible    (route_visible)
  );

  // route selects and default next hops, made current by a profile commit
  function automatic logic [ROUTE_TABLES-1:0] table_onehot(logic enable,
                                                           logic [ROUTE_TABLE_W-1:0] number);
    logic [ROUTE_TABLES-1:0] tables;
    for (int table_index = 0; table_index < ROUTE_TABLES; table_index++) begin
      tables[table_index] = enable && 32'(number) == table_index;
    end
    return tables;
  endfunction

  // the current table of each family is also kept one-hot, for the root sample
  always_ff @(posedge i_clk) begin
    for (int profile = 0; profile < PROFILES; profile++) begin
      if (!i_rst_n) begin
        route_staged_r[profile]  <= '0;
        route_current_r[profile] <= '0;
        ipv4_tables_r[profile]   <= '0;
        ipv6_tables_r[profile]   <= '0;
        hop_staged_r[profile]    <= '0;
        hop_current_r[profile]   <= '0;
      end else begin
        if (route_select_write_hit[profile]) route_staged_r[profile] <= i_route_select_write.select;
        if (next_hop_write_hit[profile]) hop_staged_r[profile] <= i_next_hop_write.next_hop;
        if (default_apply_hit[profile]) begin
          route_current_r[profile] <= route_staged_r[profile];
          ipv4_tables_r[profile] <= table_onehot(
              route_staged_r[profile].ipv4_enable, route_staged_r[profile].ipv4_table
          );
          ipv6_tables_r[profile] <= table_onehot(
              route_staged_r[profile].ipv6_enable, route_staged_r[profile].ipv6_table
          );
          hop_current_r[profile] <= hop_staged_r[profile];
        end
      end
    end
  end

  always_comb begin
    o_route_select_staged = '0;
    o_next_hop_staged = '0;
    for (int profile = 0; profile < PROFILES; profile++) begin
      if (32'(i_default_select) == profile) begin
        o_route_select_staged = route_staged_r[profile];
        o_next_hop_staged = hop_staged_r[profile];
      end
    end
  end

  // fail next hop, root copy one cycle behind
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_hop_arch_r  <= '0;
      fail_hop_root_r  <= '0;
      fail_hop_apply_r <= 1'b0;
    end else begin
      if (i_fail_hop_write.valid) fail_hop_arch_r <= i_fail_hop_write.next_hop;
      fail_hop_apply_r <= i_fail_hop_write.valid;
      if (fail_hop_apply_r) fail_hop_root_r <= fail_hop_arch_r;
    end
  end

  assign o_fail_next_hop = fail_hop_arch_r;

  // register queries against the architectural select
  always_comb begin
    for (int tree = 0; tree < MAX_TREES; tree++) o_query_state[tree] = '0;
    for (int profile = 0; profile < PROFILES; profile++) begin
      for (int tree = 0; tree < TREES; tree++) begin
        if (32'(i_query.profile) == profile) begin
          o_query_state[tree] = tree_state[profile*TREES+tree];
        end
      end
    end

    // a route commit checks its table in place of the last pipeline's tree
    if (i_query.route) begin
      o_query_state[LAST_TREE] = '0;
      for (int table_index = 0; table_index < ROUTE_TABLES; table_index++) begin
        if (32'(i_query.route_table) == table_index) begin
          o_query_state[LAST_TREE] = route_state[table_index];
        end
      end
    end
  end

  always_comb begin
    o_query_route_enabled = 1'b0;
    for (int profile = 0; profile < PROFILES; profile++) begin
      if (32'(i_query.profile) == profile) begin
        o_query_route_enabled = route_staged_r[profile].ipv4_enable ||
            route_staged_r[profile].ipv6_enable;
      end
    end
  end

  // root sample, shared state
  descriptor_t visible_desc[PROFILES][TREES];

  always_comb begin
    for (int profile = 0; profile < PROFILES; profile++) begin
      for (int tree = 0; tree < TREES; tree++) begin
        visible_desc[profile][tree] = tree_visible[profile*TREES+tree];
      end
    end
  end

  logic [PROFILES-1:0] profile_routes;

  always_comb begin
    for (int profile = 0; profile < PROFILES; profile++) begin
      profile_routes[profile] = route_current_r[profile].ipv4_enable ||
          route_current_r[profile].ipv6_enable;
    end
  end

  // Cut-0 reads of the next cycle, for the maintenance grants of those
  // memories. Each profile and route table gives one bit from its visible
  // descriptor, so the announcement passes no descriptor through the select.
  logic [TREES-1:0] visible_cut0[PROFILES];
  logic [ROUTE_TABLES-1:0] route_cut0;

  always_comb begin
    for (int profile = 0; profile < PROFILES; profile++) begin
      for (int tree = 0; tree < TREES; tree++) begin
        visible_cut0[profile][tree] = visible_desc[profile][tree].valid &&
            visible_desc[profile][tree].pointer.level == LEVEL_CUT0;
      end
    end
    for (int table_index = 0; table_index < ROUTE_TABLES; table_index++) begin
      route_cut0[table_index] = route_visible[table_index].valid &&
          route_visible[table_index].pointer.level == LEVEL_CUT0;
    end
  end

  // Every lane samples the shared state in the same cycle, from its own key's profile and
  // family, so both keys of a beat see one version.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [PROFILE_INDEX_W-1:0] sample_profile;
    logic [PROFILES-1:0] sample_select;
    logic sample_lookup;

    // A bad key samples profile 0 to keep the index in range. The descriptors
    // and route tables are chosen by the one-hot select, the line fields by the
    // index.
    always_comb begin
      sample_profile = '0;
      for (int profile = 0; profile < PROFILES; profile++) begin
        if (32'(i_line[lane].key.profile) == profile) sample_profile = PROFILE_INDEX_W'(profile);
      end
    end

    always_comb begin
      for (int profile = 0; profile < PROFILES; profile++) begin
        sample_select[profile] = 32'(i_line[lane].key.profile) == profile;
      end
      if (32'(i_line[lane].key.profile) >= PROFILES) sample_select[0] = 1'b1;
    end

    assign sample_lookup = i_line[lane].valid && !i_line[lane].bad_key;

    // The table of each profile for the key's family is one-hot in flops, so the
    // table choice adds only an and-or behind the profile select.
    logic [ROUTE_TABLES-1:0] family_tables[PROFILES];

    always_comb begin
      for (int profile = 0; profile < PROFILES; profile++) begin
        family_tables[profile] = i_line[lane].key.ipv4 ? ipv4_tables_r[profile] :
            ipv6_tables_r[profile];
      end
    end

    logic sample_route;
    logic [ROUTE_TABLES-1:0] sample_tables;
    descriptor_t route_desc;
    descriptor_t sample_desc[MAX_TREES];

    always_comb begin
      sample_route  = 1'b0;
      sample_tables = '0;
      for (int profile = 0; profile < PROFILES; profile++) begin
        sample_route = sample_route || (sample_select[profile] && profile_routes[profile]);
        sample_tables = sample_tables |
            ({ROUTE_TABLES{sample_select[profile]}} & family_tables[profile]);
      end
    end

    // an enabled family with no table leaves the descriptor invalid, so the pipeline misses
    always_comb begin
      route_desc = '0;
      for (int table_index = 0; table_index < ROUTE_TABLES; table_index++) begin
        route_desc = route_desc | ({DESC_W{sample_tables[table_index]}} & route_visible[table_index]);
      end
    end

    always_comb begin
      for (int tree = 0; tree < MAX_TREES; tree++) begin
        sample_desc[tree] = '0;
        for (int profile = 0; profile < PROFILES; profile++) begin
          if (tree < TREES) begin
            sample_desc[tree] = sample_desc[tree] |
                ({DESC_W{sample_select[profile]}} & visible_desc[profile][tree]);
          end
        end
      end
      if (sample_route) sample_desc[LAST_TREE] = route_desc;
    end

    line_t sampled_line;
    logic line3_valid_r;
    line_t line3_r;
    logic [MAX_TREES-1:0] desc3_valid_r;
    descriptor_t desc3_r[MAX_TREES];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) line3_valid_r <= 1'b0;
      else line3_valid_r <= i_line[lane].valid;
    end

    always_comb begin
      sampled_line = i_line[lane];
      sampled_line.epoch = root_epoch_r;
      sampled_line.route = sample_lookup && sample_route;
      sampled_line.default_next_hop = hop_current_r[sample_profile];
      sampled_line.fail_next_hop = fail_hop_root_r;
      sampled_line.default_action = default_current_r[sample_profile];
      sampled_line.fail_action = fail_root_r;
    end

    always_ff @(posedge i_clk) begin
      if (i_line[lane].valid) line3_r <= sampled_line;
    end

    always_ff @(posedge i_clk) begin
      for (int tree = 0; tree < MAX_TREES; tree++) begin
        if (!i_rst_n || tree >= TREES) begin
          desc3_valid_r[tree] <= 1'b0;
        end else begin
          desc3_valid_r[tree] <= sample_lookup && sample_desc[tree].valid;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      for (int tree = 0; tree < MAX_TREES; tree++) begin
        if (tree >= TREES) begin
          desc3_r[tree] <= '0;
        end else if (sample_lookup) begin
          desc3_r[tree] <= sample_desc[tree];
        end
      end
    end

    // The cut-0 reads of the next cycle take a profile select of their own, kept apart in
    // synthesis, because the descriptor select fans out to every descriptor bit and its
    // buffer tree would sit on this path.
    (* keep *) logic [PROFILES-1:0] announce_select;
    logic announce_route;
    logic [ROUTE_TABLES-1:0] announce_tables;
    logic [MAX_TREES-1:0] sample_cut0;

    always_comb begin
      for (int profile = 0; profile < PROFILES; profile++) begin
        announce_select[profile] = 32'(i_line[lane].key.profile) == profile;
      end
      if (32'(i_line[lane].key.profile) >= PROFILES) announce_select[0] = 1'b1;
    end

    always_comb begin
      announce_route = 1'b0;
      announce_tables = '0;
      sample_cut0 = '0;
      for (int profile = 0; profile < PROFILES; profile++) begin
        announce_route = announce_route || (announce_select[profile] && profile_routes[profile]);
        announce_tables = announce_tables |
            ({ROUTE_TABLES{announce_select[profile]}} & family_tables[profile]);
        sample_cut0[TREES-1:0] = sample_cut0[TREES-1:0] |
            ({TREES{announce_select[profile]}} & visible_cut0[profile]);
      end
      if (announce_route) sample_cut0[LAST_TREE] = |(announce_tables & route_cut0);
      for (int tree = 0; tree < MAX_TREES; tree++) begin
        o_next_cut0[lane][tree] = sample_lookup && sample_cut0[tree];
      end
    end

    always_comb begin
      o_line[lane] = line3_r;
      o_line[lane].valid = line3_valid_r;
      for (int tree = 0; tree < MAX_TREES; tree++) begin
        o_desc[lane][tree] = desc3_r[tree];
        o_desc[lane][tree].valid = desc3_valid_r[tree];
      end
    end
  end

`ifndef SYNTHESIS
  a_apply_follows_point :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> i_commit_apply == $past(
      i_commit_point
  ));

  a_fail_write_lags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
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

  // the tree select bits by profile
  logic [TREES-1:0] arch_select[PROFILES];
  logic [TREES-1:0] root_select[PROFILES];

  always_comb begin
    for (int profile = 0; profile < PROFILES; profile++) begin
      arch_select[profile] = tree_arch_select[profile*TREES+:TREES];
      root_select[profile] = tree_root_select[profile*TREES+:TREES];
    end
  end

  // a key sampled in cycle s was accepted in s - 2 and sees every commit point up to it
  for (genvar profile = 0; profile < PROFILES; profile++) begin : g_version_check
    a_sample_version :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        root_select[profile] == reference_delayed_r[profile]);
  end

  a_fail_hop_lags :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) && $past(
      i_fail_hop_write.valid, 2
  ) |-> fail_hop_root_r == $past(
      i_fail_hop_write.next_hop, 2
  ));

  // the control registers refuse table numbers past the build
  a_route_write_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_desc_write.valid && i_desc_write.route |-> 32'(i_desc_write.route_table) < ROUTE_TABLES);

  a_route_select_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_route_select_write.valid |->
      (!i_route_select_write.select.ipv4_enable ||
       32'(i_route_select_write.select.ipv4_table) < ROUTE_TABLES) &&
      (!i_route_select_write.select.ipv6_enable ||
       32'(i_route_select_write.select.ipv6_table) < ROUTE_TABLES));

  a_route_point_form :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_point.valid && i_commit_point.route |->
      32'(i_commit_point.route_table) < ROUTE_TABLES && i_commit_point.profile == '0 &&
      i_commit_point.tree_mask == '0 && !i_commit_point.spill);

  // reference route selects kept from the commit points alone
  logic [ROUTE_TABLES-1:0] reference_tables_r;
  logic [ROUTE_TABLES-1:0] reference_tables_delayed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reference_tables_r <= '0;
      reference_tables_delayed_r <= '0;
    end else begin
      for (int table_index = 0; table_index < ROUTE_TABLES; table_index++) begin
        if (i_commit_point.valid && i_commit_point.route &&
            32'(i_commit_point.route_table) == table_index) begin
          reference_tables_r[table_index] <= !reference_tables_r[table_index];
        end
      end
      reference_tables_delayed_r <= reference_tables_r;
    end
  end

  a_route_arch_version :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) route_arch_select == reference_tables_r);

  a_route_sample_version :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      route_root_select == reference_tables_delayed_r);

  // each lane's sample again, by plain indexing
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    descriptor_t reference_last;
    logic reference_route;

    always_comb begin
      route_select_t select;
      logic enable;
      logic [ROUTE_TABLE_W-1:0] table_number;
      select = route_current_r[g_lane[lane].sample_profile];
      enable = i_line[lane].key.ipv4 ? select.ipv4_enable : select.ipv6_enable;
      table_number = i_line[lane].key.ipv4 ? select.ipv4_table : select.ipv6_table;
      reference_route = select.ipv4_enable || select.ipv6_enable;
      reference_last = visible_desc[g_lane[lane].sample_profile][LAST_TREE];
      if (reference_route) begin
        reference_last = '0;
        for (int table_index = 0; table_index < ROUTE_TABLES; table_index++) begin
          if (enable && 32'(table_number) == table_index) begin
            reference_last = route_visible[table_index];
          end
        end
      end
    end

    logic sample_check_r;
    logic reference_route_r;
    descriptor_t reference_last_r;
    logic [EPOCH_W-1:0] sample_epoch_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        sample_check_r <= 1'b0;
        reference_route_r <= 1'b0;
        reference_last_r <= '0;
        sample_epoch_r <= '0;
      end else begin
        sample_check_r <= g_lane[lane].sample_lookup;
        reference_route_r <= reference_route;
        reference_last_r <= reference_last;
        sample_epoch_r <= root_epoch_r;
      end
    end

    // banks never written hold unknown fields, so only a valid descriptor is compared whole
    a_route_sample :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        sample_check_r |-> o_line[lane].route == reference_route_r &&
        o_desc[lane][LAST_TREE].valid == reference_last_r.valid &&
        (!o_desc[lane][LAST_TREE].valid || o_desc[lane][LAST_TREE] == reference_last_r));

    a_route_only_looked_up :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_line[lane].valid && o_line[lane].route |-> !o_line[lane].bad_key);

    a_line_epoch :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_line[lane].valid |-> o_line[lane].epoch == sample_epoch_r);

    // the one-hot select agrees with the index, and the cut-0 announcement with the sample
    a_sample_select :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_line[lane].valid |-> $onehot(
        g_lane[lane].sample_select
    ) && g_lane[lane].sample_select[g_lane[lane].sample_profile]);

    for (genvar tree = 0; tree < TREES; tree++) begin : g_next_check
      a_next_cut0 :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_next_cut0[lane][tree] == (g_lane[lane].sample_lookup &&
          g_lane[lane].sample_desc[tree].valid &&
          g_lane[lane].sample_desc[tree].pointer.level == LEVEL_CUT0));
    end

    for (genvar tree = 0; tree < MAX_TREES; tree++) begin : g_desc_check
      a_desc_with_key :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_desc[lane][tree].valid |-> o_line[lane].valid && !o_line[lane].bad_key);
    end

    // both keys of a beat carry one epoch, and keys of one profile and family one version
    if (lane > 0) begin : g_other_lane
      logic same_sample;

      assign same_sample = o_line[lane].valid && o_line[0].valid &&
          !o_line[lane].bad_key && !o_line[0].bad_key &&
          o_line[lane].key.profile == o_line[0].key.profile &&
          o_line[lane].key.ipv4 == o_line[0].key.ipv4;

      a_lanes_one_epoch :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_line[lane].valid && o_line[0].valid |-> o_line[lane].epoch == o_line[0].epoch &&
          o_line[lane].fail_action == o_line[0].fail_action &&
          o_line[lane].fail_next_hop == o_line[0].fail_next_hop);

      a_lanes_one_version :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          same_sample |-> o_line[lane].route == o_line[0].route &&
          o_line[lane].default_action == o_line[0].default_action &&
          o_line[lane].default_next_hop == o_line[0].default_next_hop);

      for (genvar tree = 0; tree < MAX_TREES; tree++) begin : g_desc_version
        a_lanes_one_descriptor :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            same_sample |-> o_desc[lane][tree].valid == o_desc[0][tree].valid &&
            (!o_desc[0][tree].valid || o_desc[lane][tree] == o_desc[0][tree]));
      end
    end
  end

  // a route commit leaves every profile's selects, actions and next hops alone
  localparam int CURRENT_W = $bits(action_t) + $bits(route_select_t) + NEXT_HOP_W;

  logic [PROFILES-1:0][TREES-1:0] arch_packed;
  logic [PROFILES-1:0][TREES-1:0] root_packed;
  logic [PROFILES-1:0][CURRENT_W-1:0] current_packed;

  always_comb begin
    for (int profile = 0; profile < PROFILES; profile++) begin
      arch_packed[profile] = arch_select[profile];
      root_packed[profile] = root_select[profile];
      current_packed[profile] = {
        default_current_r[profile], route_current_r[profile], hop_current_r[profile]
      };
    end
  end

  a_route_point_keeps_profiles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_commit_point.valid && i_commit_point.route
  ) |-> arch_packed == $past(
      arch_packed
  ));

  a_route_apply_keeps_profiles :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_commit_apply.valid && i_commit_apply.route
  ) |-> root_packed == $past(
      root_packed
  ) && current_packed == $past(
      current_packed
  ));

  // the one-hot tables agree with the route selects
  for (genvar profile = 0; profile < PROFILES; profile++) begin : g_tables_check
    a_family_tables :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ipv4_tables_r[profile] == table_onehot(
        route_current_r[profile].ipv4_enable, route_current_r[profile].ipv4_table
    ) && ipv6_tables_r[profile] == table_onehot(
        route_current_r[profile].ipv6_enable, route_current_r[profile].ipv6_table
    ));
  end

`endif

endmodule
