module sk_merge
  import sk_pkg::*;
#(
    parameter int TREES = 4,
    parameter int RULES = 32768,
    parameter int LANE = 0,
    parameter int IMAGE_DEPTH = 1
) (
    input  logic           i_clk,
    input  logic           i_rst_n,
    // only some stages and fields of the key line are read here
    // verilator lint_off UNUSEDSIGNAL
    input  line_t          i_line        [  LATENCY],
    // verilator lint_on UNUSEDSIGNAL
    input  tree_result_t   i_tree_result [MAX_TREES],
    input  spill_result_t  i_spill_result,
    input  mnt_cmd_t       i_mnt_cmd,
    output mnt_status_t    o_mnt_status,
    output ecc_report_t    o_report,
    output logic           o_init_done,
    output meter_req_t     o_meter_req,
    output meter_class_t   o_meter_class,
    input  meter_rsp_t     i_meter_rsp,
    output logic           o_push,
    output result_t        o_result,
    output route_result_t  o_route,
    output meter_result_t  o_meter,
    output result_events_t o_events,
    output stats_event_t   o_stats
);

  localparam int ACTION_DEPTH = action_depth(RULES);
  localparam int ACTION_ROW_BITS = $clog2(ACTION_DEPTH);
  localparam int WORD_BITS = $clog2(ACTION_WORDS);
  localparam int PAIRS = MAX_TREES / 2;
  localparam int STAGE_BEST = STAGE_MERGE + 1;
  localparam int STAGE_READ = STAGE_ACTION + 1;

  typedef struct packed {
    logic                 tree_hit;
    logic                 spill_hit;
    logic                 uncorrectable;
    logic [RULE_ID_W-1:0] rule_id;
    action_t              action;
  } winner_t;

  // true when a wins over b; b keeps a tie
  function automatic logic beats(logic a_hit, logic [PRIO_W-1:0] a_prio,
                                 logic [RULE_ID_W-1:0] a_rule_id, logic b_hit,
                                 logic [PRIO_W-1:0] b_prio, logic [RULE_ID_W-1:0] b_rule_id);
    return a_hit && (!b_hit || {a_prio, a_rule_id} < {b_prio, b_rule_id});
  endfunction

  // stage 32: tree pairs, and every tree against the spill bank. A key with a
  // route table takes no rule from the last pipeline, only its error bit.
  tree_result_t tree_result[MAX_TREES];
  logic [MAX_TREES-1:0] over_spill;
  tree_result_t pair_best[PAIRS];
  logic [PAIRS-1:0] pair_over_spill;

  always_comb begin
    for (int tree = 0; tree < MAX_TREES; tree++) begin
      tree_result[tree] = '0;
      if (tree < TREES) tree_result[tree] = i_tree_result[tree];
      if (tree == TREES - 1 && i_line[STAGE_MERGE].route) tree_result[tree].hit = 1'b0;
      over_spill[tree] = beats(
        tree_result[tree].hit,
        tree_result[tree].prio,
        tree_result[tree].rule_id,
        i_spill_result.hit,
        i_spill_result.prio,
        i_spill_result.rule_id
      );
    end

    for (int pair = 0; pair < PAIRS; pair++) begin
      pair_best[pair] = tree_result[2*pair];
      pair_over_spill[pair] = over_spill[2*pair];
      if (beats(
              tree_result[2*pair+1].hit,
              tree_result[2*pair+1].prio,
              tree_result[2*pair+1].rule_id,
              tree_result[2*pair].hit,
              tree_result[2*pair].prio,
              tree_result[2*pair].rule_id
          )) begin
        pair_best[pair] = tree_result[2*pair+1];
        pair_over_spill[pair] = over_spill[2*pair+1];
      end
      pair_best[pair].uncorrectable = tree_result[2*pair].uncorrectable ||
          tree_result[2*pair+1].uncorrectable;
    end
  end

  // route winner, carried beside the rule winner up to the result
  route_result_t route_winner;

  always_comb begin
    route_winner.route_hit = i_line[STAGE_MERGE].route && i_tree_result[TREES-1].hit;
    route_winner.route_id  = i_tree_result[TREES-1].rule_id;
    route_winner.next_hop  = i_tree_result[TREES-1].action_index;
  end

  tree_result_t pair_r[PAIRS];
  logic [PAIRS-1:0] pair_over_spill_r;
  logic spill_hit_r;
  logic [RULE_ID_W-1:0] spill_rule_id_r;
  action_t spill_action_r;
  route_result_t route33_r;

  always_ff @(posedge i_clk) begin
    if (i_line[STAGE_MERGE].valid) begin
      pair_r <= pair_best;
      pair_over_spill_r <= pair_over_spill;
      spill_hit_r <= i_spill_result.hit;
      spill_rule_id_r <= i_spill_result.rule_id;
      spill_action_r <= i_spill_result.action;
      route33_r <= route_winner;
    end
  end

  // stage 33: best tree, then the spill bank
  logic pick_second;
  logic tree_over_spill;
  winner_t winner;
  logic [ACTION_INDEX_W-1:0] action_index;

  always_comb begin
    pick_second = beats(
      pair_r[1].hit,
      pair_r[1].prio,
      pair_r[1].rule_id,
      pair_r[0].hit,
      pair_r[0].prio,
      pair_r[0].rule_id
    );
    tree_over_spill = pick_second ? pair_over_spill_r[1] : pair_over_spill_r[0];

    winner = '0;
    winner.uncorrectable = pair_r[0].uncorrectable || pair_r[1].uncorrectable;
    action_index = pick_second ? pair_r[1].action_index : pair_r[0].action_index;
    if (tree_over_spill) begin
      winner.tree_hit = 1'b1;
      winner.rule_id  = pick_second ? pair_r[1].rule_id : pair_r[0].rule_id;
    end else if (spill_hit_r) begin
      winner.spill_hit = 1'b1;
      winner.rule_id = spill_rule_id_r;
      winner.action = spill_action_r;
    end
  end

  winner_t winner34_r;
  route_result_t route34_r;
  // rows wrap at the memory depth, so small builds drop the upper index bits
  // verilator lint_off UNUSEDSIGNAL
  logic [ACTION_INDEX_W-1:0] action_index34_r;
  // verilator lint_on UNUSEDSIGNAL

  logic read34_nxt;
  logic read34_r;
  logic meter34_r;

  assign read34_nxt = i_line[STAGE_BEST].valid && !i_line[STAGE_BEST].bad_key &&
      winner.tree_hit && !winner.uncorrectable;

  // the read enable leaves a flop, so the memory sees no logic ahead of it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read34_r  <= 1'b0;
      meter34_r <= 1'b0;
    end else begin
      read34_r <= read34_nxt;
      meter34_r <= i_line[STAGE_BEST].valid && !i_line[STAGE_BEST].bad_key &&
          (winner.tree_hit || winner.spill_hit) && !winner.uncorrectable;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_line[STAGE_BEST].valid) begin
      winner34_r <= winner;
      action_index34_r <= action_index;
      route34_r <= route33_r;
    end
  end

  // maintenance bus, two stages to the action memory
  mnt_cmd_t mnt_entry_r;
  mnt_cmd_t mnt_slot_r;
  mnt_status_t mnt_status_r;
  logic mnt_entry_nxt;

  assign mnt_entry_nxt = i_mnt_cmd.valid && (i_mnt_cmd.mem_id == MEM_ID_ACTION);

  sk_mnt_stage u_mnt_entry (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_take (mnt_entry_nxt),
      .i_cmd  (i_mnt_cmd),
      .o_cmd  (mnt_entry_r)
  );

  sk_mnt_stage u_mnt_slot (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_take (mnt_entry_r.valid),
      .i_cmd  (mnt_entry_r),
      .o_cmd  (mnt_slot_r)
  );

  // stage 34: action address, and the winner to the meter
  assign o_meter_req.valid = meter34_r;
  assign o_meter_req.rule_id = winner34_r.rule_id;
  assign o_meter_req.frame_length = i_line[STAGE_ACTION].key.frame_length;

  logic action_read;
  logic [ACTION_ROW_BITS-1:0] action_row;

  assign action_read = read34_r;
  assign action_row  = action_index34_r[WORD_BITS+:ACTION_ROW_BITS];

  logic [ACTION_ROW_DATA_W-1:0] action_rdata;
  logic [ACTION_WORDS-1:0] action_corrected;
  logic [ACTION_WORDS-1:0] action_uncorrectable;
  mnt_status_t mnt_status;

  sk_ecc_mem #(
      .DEPTH(ACTION_DEPTH),
      .DATA_W(ACTION_DATA_W),
      .WORDS(ACTION_WORDS),
      .MEM_ID(MEM_ID_ACTION),
      .LANE(LANE),
      .IMAGE_DEPTH(IMAGE_DEPTH)
  ) u_action_mem (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .o_init_done        (o_init_done),
      .i_key_re           (action_read),
      .i_key_re_next      (read34_nxt),
      .i_key_row          (action_row),
      .o_key_rdata        (action_rdata),
      .o_key_corrected    (action_corrected),
      .o_key_uncorrectable(action_uncorrectable),
      .i_mnt_cmd          (mnt_slot_r),
      .o_mnt_status       (mnt_status)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) mnt_status_r <= '0;
    else mnt_status_r <= mnt_status;
  end

  assign o_mnt_status = mnt_status_r;

  logic read35_r;
  logic meter35_r;
  logic [ACTION_ROW_BITS-1:0] row35_r;
  logic [WORD_BITS-1:0] word35_r;
  winner_t winner35_r;
  route_result_t route35_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read35_r  <= 1'b0;
      meter35_r <= 1'b0;
    end else begin
      read35_r  <= action_read;
      meter35_r <= meter34_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_line[STAGE_ACTION].valid) begin
      row35_r <= action_row;
      word35_r <= action_index34_r[WORD_BITS-1:0];
      winner35_r <= winner34_r;
      route35_r <= route34_r;
    end
  end

  // stage 35: corrected row and its status
  logic [ACTION_ROW_DATA_W-1:0] rdata36_r;
  logic word_uncorrectable;
  logic word_corrected;
  logic [WORD_BITS-1:0] word36_r;
  logic word_uncorrectable36_r;
  winner_t winner36_r;
  route_result_t route36_r;
  ecc_report_t report_r;

  // errors in the other words of the row are left to the scrubber
  assign word_uncorrectable = action_uncorrectable[word35_r];
  assign word_corrected = action_corrected[word35_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_uncorrectable36_r <= 1'b0;
      report_r <= '0;
    end else begin
      word_uncorrectable36_r <= read35_r && word_uncorrectable;
      report_r <= '0;
      if (read35_r && (word_corrected || word_uncorrectable)) begin
        report_r.valid <= 1'b1;
        report_r.uncorrectable <= word_uncorrectable;
        report_r.mem_id <= MEM_ID_ACTION;
        report_r.row <= ROW_W'(row35_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (read35_r) rdata36_r <= action_rdata;
    if (i_line[STAGE_READ].valid) begin
      word36_r   <= word35_r;
      winner36_r <= winner35_r;
      route36_r  <= route35_r;
    end
  end

  // one more register, so the key report leaves with the scrub status latency
  ecc_report_t report_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) report_out_r <= '0;
    else report_out_r <= report_r;
  end

  assign o_report = report_out_r;

  // stage 35: the winner's corrected class, which the meter takes from flops.
  // A spill winner carries its own action, and of a read word only the class
  // is used.
  // verilator lint_off UNUSEDSIGNAL
  action_t read_action;
  // verilator lint_on UNUSEDSIGNAL
  logic [RATE_CLASS_W-1:0] rate_class;
  logic metered;
  meter_class_t meter_class36_r;

  assign read_action = action_t'(action_rdata[word35_r*ACTION_DATA_W+:ACTION_DATA_W]);
  assign rate_class = winner35_r.spill_hit ? winner35_r.action.rate_class : read_action.rate_class;
  assign metered = meter35_r && !(read35_r && word_uncorrectable) && rate_class != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meter_class36_r <= '0;
    end else begin
      meter_class36_r.metered <= metered;
      meter_class36_r.rate_class <= metered ? rate_class : '0;
    end
  end

  assign o_meter_class = meter_class36_r;

  // stage 36: select the word and format the result
  action_t ram_action;
  result_t result;
  result_events_t events;
  logic route_error;
  route_result_t route;

  assign ram_action = action_t'(rdata36_r[word36_r*ACTION_DATA_W+:ACTION_DATA_W]);

  // route result, first case that applies
  assign route_error = i_line[STAGE_SELECT].bad_key || winner36_r.uncorrectable ||
      word_uncorrectable36_r;

  always_comb begin
    route = '0;
    if (route_error) route.next_hop = i_line[STAGE_SELECT].fail_next_hop;
    else if (route36_r.route_hit) route = route36_r;
    else route.next_hop = i_line[STAGE_SELECT].default_next_hop;
  end

  always_comb begin
    result = '0;
    result.tag = i_line[STAGE_SELECT].key.tag;
    events = '0;
    events.result = i_line[STAGE_SELECT].valid;
    events.route_hit = i_line[STAGE_SELECT].valid && !route_error && route36_r.route_hit;
    events.route_miss = i_line[STAGE_SELECT].valid && !route_error && !route36_r.route_hit;
    if (i_line[STAGE_SELECT].bad_key) begin
      result.action = i_line[STAGE_SELECT].fail_action;
      result.err_bad_key = 1'b1;
      events.bad_key = i_line[STAGE_SELECT].valid;
    end else if (winner36_r.uncorrectable || word_uncorrectable36_r) begin
      result.action = i_line[STAGE_SELECT].fail_action;
      result.err_uncorrectable = 1'b1;
      events.uncorrectable = i_line[STAGE_SELECT].valid;
    end else if (winner36_r.spill_hit) begin
      result.action = winner36_r.action;
      result.hit = 1'b1;
      result.spill_hit = 1'b1;
      result.rule_id = winner36_r.rule_id;
      events.hit = i_line[STAGE_SELECT].valid;
      events.spill_hit = i_line[STAGE_SELECT].valid;
    end else if (winner36_r.tree_hit) begin
      result.action = ram_action;
      result.hit = 1'b1;
      result.rule_id = winner36_r.rule_id;
      events.hit = i_line[STAGE_SELECT].valid;
    end else begin
      result.action = i_line[STAGE_SELECT].default_action;
      events.miss   = i_line[STAGE_SELECT].valid;
    end
  end

  // stages 37 and 38: the result waits for the meter
  result_t result37_r;
  route_result_t route37_r;
  result_events_t events37_r;
  logic metered37_r;
  result_t result38_r;
  route_result_t route38_r;
  result_events_t events38_r;
  logic metered38_r;
  result_t result39_r;
  route_result_t route39_r;
  result_events_t events39_r;
  logic metered39_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events37_r  <= '0;
      metered37_r <= 1'b0;
      events38_r  <= '0;
      metered38_r <= 1'b0;
      events39_r  <= '0;
      metered39_r <= 1'b0;
    end else begin
      events37_r  <= events;
      metered37_r <= meter_class36_r.metered;
      events38_r  <= events37_r;
      metered38_r <= metered37_r;
      events39_r  <= events38_r;
      metered39_r <= metered38_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_line[STAGE_SELECT].valid) begin
      result37_r <= result;
      route37_r  <= route;
    end
    if (i_line[STAGE_METER_BOUNDS].valid) begin
      result38_r <= result37_r;
      route38_r  <= route37_r;
    end
    if (i_line[STAGE_METER_LOOP].valid) begin
      result39_r <= result38_r;
      route39_r  <= route38_r;
    end
  end

  // stage 39: the meter's answer, then into the result queue. A meter row that
  // was uncorrectable turns a hit into the fail result, so it is no hit for the
  // statistics and no route result.
  result_t final_result;
  route_result_t final_route;
  meter_result_t final_meter;
  result_events_t final_events;
  logic meter_failed;

  assign meter_failed = metered39_r && i_meter_rsp.uncorrectable;

  always_comb begin
    final_result = result39_r;
    final_route  = route39_r;
    final_meter  = '0;
    final_events = events39_r;
    if (meter_failed) begin
      final_result.action = i_line[STAGE_RESULT].fail_action;
      final_result.err_uncorrectable = 1'b1;
      final_result.hit = 1'b0;
      final_result.spill_hit = 1'b0;
      final_result.rule_id = '0;
      final_route = '0;
      final_route.next_hop = i_line[STAGE_RESULT].fail_next_hop;
      final_events.hit = 1'b0;
      final_events.spill_hit = 1'b0;
      final_events.route_hit = 1'b0;
      final_events.route_miss = 1'b0;
      final_events.uncorrectable = 1'b1;
    end else if (metered39_r) begin
      final_meter.metered = 1'b1;
      final_meter.color   = i_meter_rsp.color;
      if (i_meter_rsp.drop) final_result.action.verdict = VERDICT_DROP;
      final_events.green = i_meter_rsp.color == COLOR_GREEN;
      final_events.yellow = i_meter_rsp.color == COLOR_YELLOW;
      final_events.red = i_meter_rsp.color == COLOR_RED;
    end
  end

  assign o_push   = i_line[STAGE_RESULT].valid;
  assign o_result = final_result;
  assign o_route  = final_route;
  assign o_meter  = final_meter;

  // The counters and the statistics take their events one cycle after the
  // push, so that the meter's answer does not travel on to them in its cycle.
  result_events_t events40_r;
  stats_event_t   stats40_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      events40_r <= '0;
      stats40_r  <= '0;
    end else begin
      events40_r <= final_events;
      stats40_r.valid <= o_push && final_result.hit;
      if (o_push) begin
        stats40_r.rule_id <= final_result.rule_id;
        stats40_r.frame_length <= i_line[STAGE_RESULT].key.frame_length;
      end
    end
  end

  assign o_events = events40_r;
  assign o_stats  = stats40_r;

`ifndef SYNTHESIS
  a_no_read_for_bad_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      action_read |-> i_line[STAGE_ACTION].valid && !i_line[STAGE_ACTION].bad_key);

  a_events_with_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_events.result == $past(
      o_push
  ));

  a_one_outcome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      o_push
  ) |-> $onehot(
      {o_events.hit, o_events.miss, o_events.uncorrectable, o_events.bad_key}
  ));

  a_hit_clean :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_push && o_result.hit |-> !o_result.err_bad_key && !o_result.err_uncorrectable);

  a_stats_on_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_stats.valid == $past(
      o_push && o_result.hit
  ));

  a_report_after_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) && o_report.valid |-> $past(
      read35_r, 2
  ));

  a_mnt_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && mnt_entry_nxt |-> ##2 mnt_slot_r == $past(
      i_mnt_cmd, 2
  ));

  a_mnt_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) && mnt_slot_r.valid |-> $past(
      mnt_entry_nxt, 2
  ));

  a_mnt_row_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mnt_entry_nxt |-> 32'(i_mnt_cmd.row) < ACTION_DEPTH);

  mnt_status_t slot_status_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) slot_status_r <= '0;
    else slot_status_r <= mnt_status;
  end

  a_status_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mnt_status == slot_status_r);

  a_winner_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_line[STAGE_BEST].valid |-> !(winner.tree_hit && winner.spill_hit));

  // route result
  a_route_for_routed_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_push && i_line[STAGE_RESULT].route |-> !i_line[STAGE_RESULT].bad_key);

  a_route_error_case :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_push && (o_result.err_bad_key || o_result.err_uncorrectable) |->
      !o_route.route_hit && o_route.route_id == '0 &&
      o_route.next_hop == i_line[STAGE_RESULT].fail_next_hop);

  a_route_miss_case :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_push && !o_result.err_bad_key && !o_result.err_uncorrectable && !o_route.route_hit |->
      o_route.route_id == '0 && o_route.next_hop == i_line[STAGE_RESULT].default_next_hop);

  a_route_hit_case :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_push && o_route.route_hit |-> i_line[STAGE_RESULT].route);

  a_route_events_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      o_push
  ) |-> $onehot(
      {o_events.route_hit, o_events.route_miss, o_events.uncorrectable, o_events.bad_key}
  ));

  a_route_events_with_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && (o_events.route_hit || o_events.route_miss) |-> $past(
      o_push
  ));

  a_route_hit_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_events.route_hit == $past(
      o_push && o_route.route_hit
  ));

  // the route walk never enters the rule winner
  a_route_not_rule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_line[STAGE_MERGE].valid && i_line[STAGE_MERGE].route |-> !tree_result[TREES-1].hit);

  // meters
  a_meter_request_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_meter_req.valid |-> i_line[STAGE_ACTION].valid && !i_line[STAGE_ACTION].bad_key);

  a_meter_request_on_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) action_read |-> o_meter_req.valid);

  a_meter_class_after_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_meter_class.metered |-> o_meter_class.rate_class != '0 &&
      (!$past(
      i_rst_n
  ) || !$past(
      i_rst_n, 2
  ) || $past(
      o_meter_req.valid, 2
  )));

  a_meter_class_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !o_meter_class.metered |-> o_meter_class.rate_class == '0);

  // a final hit of a nonzero class is metered, and nothing else is
  a_metered_exactly :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_push |-> o_meter.metered == (o_result.hit && o_result.action.rate_class != '0));

  a_unmetered_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_meter.metered |-> o_meter == '0);

  a_meter_color_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      metered39_r |-> i_meter_rsp.color inside {COLOR_GREEN, COLOR_YELLOW, COLOR_RED});

  a_meter_drop_red :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      metered39_r && !i_meter_rsp.uncorrectable && i_meter_rsp.drop |->
      i_meter_rsp.color == COLOR_RED);

  a_meter_failed_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      meter_failed |-> o_result.err_uncorrectable && !o_result.hit && !o_result.spill_hit &&
      o_result.rule_id == '0 && o_result.action == i_line[STAGE_RESULT].fail_action);

  a_color_events :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_events.green, o_events.yellow, o_events.red}
  ) && (!$past(
      i_rst_n
  ) || (o_events.green || o_events.yellow || o_events.red) == $past(
      o_push && o_meter.metered
  )));

  a_red_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> o_events.red == $past(
      o_push && o_meter.metered && o_meter.color == COLOR_RED
  ));
`endif

endmodule
