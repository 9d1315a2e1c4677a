module sk_lane
  import sk_pkg::*;
#(
    parameter int PROFILES    = 16,
    parameter int TREES       = 4,
    parameter int LEAF_SIZE   = 8,
    parameter int RULES       = 32768,
    parameter int LANE        = 0,
    parameter int IMAGE_DEPTH = 1
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  lane_key_t                    i_key,
    output line_t                        o_line,
    input  line_t                        i_root_line,
    input  descriptor_t                  i_desc         [MAX_TREES],
    input  logic                         i_next_cut0    [MAX_TREES],
    input  logic           [EPOCH_W-1:0] i_root_epoch,
    output drain_t                       o_drain,
    input  spill_result_t                i_spill_result,
    input  mnt_cmd_t                     i_mnt_cmd,
    output mnt_status_t                  o_mnt_status   [ MNT_MEMS],
    output ecc_report_t                  o_report       [MAX_TREES][TREE_MEMS],
    output ecc_report_t                  o_action_report,
    output logic                         o_init_done,
    output meter_req_t                   o_meter_req,
    output meter_class_t                 o_meter_class,
    input  meter_rsp_t                   i_meter_rsp,
    output logic                         o_push,
    output result_t                      o_result,
    output route_result_t                o_route,
    output meter_result_t                o_meter,
    output result_events_t               o_events,
    output stats_event_t                 o_stats
);

  // stage 1 normalize
  sk_normalize #(
      .PROFILES(PROFILES)
  ) u_normalize (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_key  (i_key),
      .o_line (o_line)
  );

  // key delay line from the root sample on
  line_t line[LATENCY];

  sk_keyline u_keyline (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_line      (i_root_line),
      .i_root_epoch(i_root_epoch),
      .o_line      (line),
      .o_drain     (o_drain)
  );

  // tree pipelines
  logic [MAX_TREES-1:0] tree_init_done;
  tree_result_t tree_result[MAX_TREES];
  mnt_status_t tree_status[MAX_TREES][TREE_MEMS];

  for (genvar tree = 0; tree < MAX_TREES; tree++) begin : g_tree
    if (tree < TREES) begin : g_pipeline
      sk_tree #(
          .TREE_INDEX (tree),
          .TREES      (TREES),
          .LEAF_SIZE  (LEAF_SIZE),
          .RULES      (RULES),
          .LANE       (LANE),
          .IMAGE_DEPTH(IMAGE_DEPTH)
      ) u_tree (
          .i_clk       (i_clk),
          .i_rst_n     (i_rst_n),
          .i_line      (line),
          .i_desc      (i_desc[tree]),
          .i_next_cut0 (i_next_cut0[tree]),
          .o_result    (tree_result[tree]),
          .i_mnt_cmd   (i_mnt_cmd),
          .o_mnt_status(tree_status[tree]),
          .o_report    (o_report[tree]),
          .o_init_done (tree_init_done[tree])
      );
    end else begin : g_absent
      assign tree_result[tree] = '0;
      assign tree_init_done[tree] = 1'b1;
      for (genvar memory = 0; memory < TREE_MEMS; memory++) begin : g_memory
        assign tree_status[tree][memory] = '0;
        assign o_report[tree][memory] = '0;
      end
    end
  end

  // merge, action read, meter request and result format
  logic action_init_done;
  mnt_status_t action_status;

  sk_merge #(
      .TREES(TREES),
      .RULES(RULES),
      .LANE(LANE),
      .IMAGE_DEPTH(IMAGE_DEPTH)
  ) u_merge (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_line        (line),
      .i_tree_result (tree_result),
      .i_spill_result(i_spill_result),
      .i_mnt_cmd     (i_mnt_cmd),
      .o_mnt_status  (action_status),
      .o_report      (o_action_report),
      .o_init_done   (action_init_done),
      .o_meter_req   (o_meter_req),
      .o_meter_class (o_meter_class),
      .i_meter_rsp   (i_meter_rsp),
      .o_push        (o_push),
      .o_result      (o_result),
      .o_route       (o_route),
      .o_meter       (o_meter),
      .o_events      (o_events),
      .o_stats       (o_stats)
  );

  assign o_init_done = (&tree_init_done) && action_init_done;

  // status of this lane's copies, by memory ID
  for (genvar tree = 0; tree < MAX_TREES; tree++) begin : g_status_tree
    for (genvar memory = 0; memory < TREE_MEMS; memory++) begin : g_status_memory
      assign o_mnt_status[tree*TREE_MEMS+memory] = tree_status[tree][memory];
    end
  end

  assign o_mnt_status[MEM_ID_ACTION] = action_status;

  if (LANE < 0 || LANE >= MAX_LANES) begin : g_lane_check
    $error("lane %0d outside 0 to %0d", LANE, MAX_LANES - 1);
  end

  if (int'(MEM_ID_ACTION) != MAX_TREES * TREE_MEMS) begin : g_status_check
    $error("the action memory ID %0d is not the last status position", MEM_ID_ACTION);
  end

`ifndef SYNTHESIS
  a_root_follows_normalize :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> i_root_line.valid == $past(
      o_line.valid
  ));

  logic [STAGE_RESULT-STAGE_NORM-1:0] key_history_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) key_history_r <= '0;
    else key_history_r <= {key_history_r[STAGE_RESULT-STAGE_NORM-2:0], i_key.valid};
  end

  a_push_follows_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_push == key_history_r[STAGE_RESULT-STAGE_NORM-1]);

  a_reads_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_key.valid |-> o_init_done);
`endif

endmodule
