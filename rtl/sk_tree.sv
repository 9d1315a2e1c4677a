module sk_tree
  import sk_pkg::*;
#(
    parameter int TREE_INDEX  = 0,
    parameter int TREES       = 4,
    parameter int LEAF_SIZE   = 8,
    parameter int RULES       = 32768,
    parameter int LANE        = 0,
    parameter int IMAGE_DEPTH = 1
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    // the tree taps a few stages of the key line and ignores the region of its descriptor
    // verilator lint_off UNUSEDSIGNAL
    input  line_t        i_line      [  LATENCY],
    input  descriptor_t  i_desc,
    input  logic         i_next_cut0,
    // verilator lint_on UNUSEDSIGNAL
    output tree_result_t o_result,
    input  mnt_cmd_t     i_mnt_cmd,
    output mnt_status_t  o_mnt_status[TREE_MEMS],
    output ecc_report_t  o_report    [TREE_MEMS],
    output logic         o_init_done
);

  localparam int CUT0_DEPTH = cut0_depth(RULES, TREES);
  localparam int CUT1_DEPTH = cut1_depth(RULES, TREES);
  localparam int SPLIT_DEPTH = split_depth(RULES, TREES);
  localparam int LEAF_DEPTH = leaf_depth(RULES, TREES, LEAF_SIZE);
  localparam logic [MEM_ID_W-1:0] MEM_ID_BASE = MEM_ID_W'(TREE_INDEX * TREE_MEMS);

  localparam pointer_t POINTER_NONE = '{level: LEVEL_NONE, default: '0};
  localparam int LOCAL_W = $clog2(TREE_MEMS);
  localparam int PIPE_W = MEM_ID_W - LOCAL_W;
  localparam logic [PIPE_W-1:0] PIPELINE = PIPE_W'(TREE_INDEX);
  localparam logic [LOCAL_W-1:0] LOCAL_BACK = LOCAL_W'(LOCAL_SPLIT0 + 3);
  localparam int LOCAL_END = LOCAL_LEAF0 + LEAF_SIZE;

  // maintenance bus entry, for this pipeline only
  mnt_cmd_t mnt_entry_r;
  logic     mnt_entry_nxt;

  assign mnt_entry_nxt = i_mnt_cmd.valid && (i_mnt_cmd.mem_id[MEM_ID_W-1:LOCAL_W] == PIPELINE);

  sk_mnt_stage u_mnt_entry (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_take (mnt_entry_nxt),
      .i_cmd  (i_mnt_cmd),
      .o_cmd  (mnt_entry_r)
  );

  // second stage in two copies, placed by the front and the back memories
  mnt_cmd_t    mnt_front_r;
  mnt_cmd_t    mnt_back_r;
  logic        mnt_front_nxt;
  logic        mnt_back_nxt;
  mnt_status_t mnt_status    [TREE_MEMS];
  ecc_report_t report        [TREE_MEMS];

  assign mnt_front_nxt = mnt_entry_r.valid && (mnt_entry_r.mem_id[LOCAL_W-1:0] < LOCAL_BACK);
  assign mnt_back_nxt  = mnt_entry_r.valid && (mnt_entry_r.mem_id[LOCAL_W-1:0] >= LOCAL_BACK);

  sk_mnt_stage u_mnt_front (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_take (mnt_front_nxt),
      .i_cmd  (mnt_entry_r),
      .o_cmd  (mnt_front_r)
  );

  sk_mnt_stage u_mnt_back (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_take (mnt_back_nxt),
      .i_cmd  (mnt_entry_r),
      .o_cmd  (mnt_back_r)
  );

  logic     [SPLIT_LEVELS+2:0] level_init_done;

  // root descriptor
  pointer_t                    root_pointer;
  logic     [ CUT_INDEX_W-1:0] root_index;

  assign root_pointer = i_desc.valid ? i_desc.pointer : POINTER_NONE;

  sk_cut_index u_root_index (
      .i_src_addr(i_line[STAGE_CUT0].key.src_addr),
      .i_dst_addr(i_line[STAGE_CUT0].key.dst_addr),
      .i_param   (i_desc.param),
      .o_index   (root_index)
  );

  // cut levels
  pointer_t                   cut_pointer     [3];
  pointer_t                   cut_next_pointer[3];
  logic                       cut_next_lookup [2];
  logic     [CUT_INDEX_W-1:0] cut_index       [3];
  logic                       cut_error       [3];

  assign cut_pointer[0] = root_pointer;
  assign cut_next_pointer[0] = '{level: LEVEL_CUT0, default: '0};
  assign cut_index[0] = root_index;
  assign cut_error[0] = 1'b0;

  for (genvar level = 0; level < 2; level++) begin : g_cut
    localparam int STAGE = STAGE_CUT0 + level * STAGES_PER_LEVEL;
    localparam int LOCAL = LOCAL_CUT0 + level;

    // the root sample is one stage ahead of cut 0 and is not on the key line
    if (level == 0) begin : g_root_next
      assign cut_next_lookup[level] = i_next_cut0;
    end else begin : g_line_next
      assign cut_next_lookup[level] = i_line[STAGE-1].valid && !i_line[STAGE-1].bad_key;
    end

    sk_cut #(
        .LEVEL(level_e'(int'(LEVEL_CUT0) + level)),
        .DEPTH((level == 0) ? CUT0_DEPTH : CUT1_DEPTH),
        .MEM_ID(MEM_ID_BASE + MEM_ID_W'(LOCAL)),
        .LANE(LANE),
        .IMAGE_DEPTH(IMAGE_DEPTH)
    ) u_cut (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_line_address(i_line[STAGE]),
        .i_line_decode (i_line[STAGE+2]),
        .i_pointer     (cut_pointer[level]),
        .i_next_lookup (cut_next_lookup[level]),
        .i_next_level  (cut_next_pointer[level].level),
        .i_index       (cut_index[level]),
        .i_error       (cut_error[level]),
        .o_pointer     (cut_pointer[level+1]),
        .o_next_pointer(cut_next_pointer[level+1]),
        .o_index       (cut_index[level+1]),
        .o_error       (cut_error[level+1]),
        .i_mnt_cmd     (mnt_front_r),
        .o_mnt_status  (mnt_status[LOCAL]),
        .o_report      (report[LOCAL]),
        .o_init_done   (level_init_done[level])
    );
  end

  // split levels
  pointer_t split_pointer     [SPLIT_LEVELS+1];
  pointer_t split_next_pointer[SPLIT_LEVELS+1];
  logic     split_error       [SPLIT_LEVELS+1];

  assign split_pointer[0] = cut_pointer[2];
  assign split_next_pointer[0] = cut_next_pointer[2];
  assign split_error[0] = cut_error[2];

  for (genvar level = 0; level < SPLIT_LEVELS; level++) begin : g_split
    localparam int STAGE = STAGE_SPLIT0 + level * STAGES_PER_LEVEL;
    localparam int LOCAL = LOCAL_SPLIT0 + level;

    sk_split #(
        .LEVEL(level_e'(int'(LEVEL_SPLIT0) + level)),
        .DEPTH(SPLIT_DEPTH),
        .MEM_ID(MEM_ID_BASE + MEM_ID_W'(LOCAL)),
        .LANE(LANE),
        .IMAGE_DEPTH(IMAGE_DEPTH)
    ) u_split (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_line_address(i_line[STAGE]),
        .i_line_decode (i_line[STAGE+2]),
        .i_pointer     (split_pointer[level]),
        .i_next_lookup (i_line[STAGE-1].valid && !i_line[STAGE-1].bad_key),
        .i_next_level  (split_next_pointer[level].level),
        .i_error       (split_error[level]),
        .o_pointer     (split_pointer[level+1]),
        .o_next_pointer(split_next_pointer[level+1]),
        .o_error       (split_error[level+1]),
        .i_mnt_cmd     ((LOCAL < int'(LOCAL_BACK)) ? mnt_front_r : mnt_back_r),
        .o_mnt_status  (mnt_status[LOCAL]),
        .o_report      (report[LOCAL]),
        .o_init_done   (level_init_done[2+level])
    );
  end

  // leaf
  mnt_status_t leaf_status[LEAF_SIZE];
  ecc_report_t leaf_report[LEAF_SIZE];

  for (genvar column = 0; column < TREE_MEMS - LOCAL_LEAF0; column++) begin : g_leaf_port
    if (column < LEAF_SIZE) begin : g_column
      assign mnt_status[LOCAL_LEAF0+column] = leaf_status[column];
      assign report[LOCAL_LEAF0+column]     = leaf_report[column];
    end else begin : g_absent
      assign mnt_status[LOCAL_LEAF0+column] = '0;
      assign report[LOCAL_LEAF0+column]     = '0;
    end
  end

  sk_leaf #(
      .LEAF_SIZE  (LEAF_SIZE),
      .DEPTH      (LEAF_DEPTH),
      .MEM_ID_BASE(MEM_ID_BASE + MEM_ID_W'(LOCAL_LEAF0)),
      .LANE       (LANE),
      .IMAGE_DEPTH(IMAGE_DEPTH)
  ) u_leaf (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_line_address(i_line[STAGE_LEAF]),
      .i_line_match  (i_line[STAGE_LEAF+2]),
      .i_pointer     (split_pointer[SPLIT_LEVELS]),
      .i_next_lookup (i_line[STAGE_LEAF-1].valid && !i_line[STAGE_LEAF-1].bad_key),
      .i_next_level  (split_next_pointer[SPLIT_LEVELS].level),
      .i_error       (split_error[SPLIT_LEVELS]),
      .o_result      (o_result),
      .i_mnt_cmd     (mnt_back_r),
      .o_mnt_status  (leaf_status),
      .o_report      (leaf_report),
      .o_init_done   (level_init_done[SPLIT_LEVELS+2])
  );

  assign o_init_done = &level_init_done;

  // status and error reports on the way out
  // Key reads report a cycle earlier in their memory than scrub reads do, so
  // their reports take one more register here. A key report and a scrub
  // report of one memory then never reach the error log in the same cycle.
  mnt_status_t mnt_status_r[TREE_MEMS];
  ecc_report_t report_r    [TREE_MEMS];

  for (genvar local_index = 0; local_index < TREE_MEMS; local_index++) begin : g_status
    if (local_index < LOCAL_END) begin : g_present
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          mnt_status_r[local_index] <= '0;
          report_r[local_index] <= '0;
        end else begin
          mnt_status_r[local_index] <= mnt_status[local_index];
          report_r[local_index] <= report[local_index];
        end
      end
    end else begin : g_absent
      assign mnt_status_r[local_index] = '0;
      assign report_r[local_index] = '0;
    end
  end

  assign o_mnt_status = mnt_status_r;
  assign o_report = report_r;

  if (TREE_INDEX < 0 || TREE_INDEX >= TREES || TREES > MAX_TREES) begin : g_index_check
    $error("tree index %0d outside %0d pipelines", TREE_INDEX, TREES);
  end

  if (STAGE_CUT0 + (2 + SPLIT_LEVELS) * STAGES_PER_LEVEL != STAGE_LEAF ||
      STAGE_LEAF + LEAF_STAGES != STAGE_MERGE) begin : g_stage_check
    $error("tree levels do not fill stages %0d to %0d", STAGE_CUT0, STAGE_MERGE - 1);
  end

`ifndef SYNTHESIS
  a_desc_with_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_desc.valid |-> i_line[STAGE_CUT0].valid && !i_line[STAGE_CUT0].bad_key);

  a_result_with_key :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result.hit || o_result.uncorrectable |->
      i_line[STAGE_MERGE].valid && !i_line[STAGE_MERGE].bad_key);

  a_result_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_result.hit && o_result.uncorrectable));

  a_miss_without_root :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_line[STAGE_CUT0].valid && !i_desc.valid |->
      ##(STAGE_MERGE - STAGE_CUT0) !o_result.hit && !o_result.uncorrectable);

  a_reads_after_init :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_line[STAGE_CUT0].valid |-> o_init_done);

  logic mnt_own;
  logic own_front;
  logic own_back;

  assign mnt_own   = i_mnt_cmd.valid && (i_mnt_cmd.mem_id[MEM_ID_W-1:LOCAL_W] == PIPELINE);
  assign own_front = mnt_own && (i_mnt_cmd.mem_id[LOCAL_W-1:0] < LOCAL_BACK);
  assign own_back  = mnt_own && (i_mnt_cmd.mem_id[LOCAL_W-1:0] >= LOCAL_BACK);

  a_mnt_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mnt_own |-> 32'(i_mnt_cmd.mem_id[LOCAL_W-1:0]) < LOCAL_END);

  a_mnt_front_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && own_front |-> ##2 mnt_front_r == $past(
      i_mnt_cmd, 2
  ) && !mnt_back_r.valid);

  a_mnt_back_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && own_back |-> ##2 mnt_back_r == $past(
      i_mnt_cmd, 2
  ) && !mnt_front_r.valid);

  a_mnt_front_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) && mnt_front_r.valid |-> $past(
      own_front, 2
  ));

  a_mnt_back_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && $past(
      i_rst_n, 2
  ) && mnt_back_r.valid |-> $past(
      own_back, 2
  ));

  for (genvar local_index = 0; local_index < TREE_MEMS; local_index++) begin : g_status_check
    if (local_index < LOCAL_END) begin : g_present
      // a sampled copy, because a simulator may read a past value of a wire
      // driven from another module's register after that register changed
      mnt_status_t slot_status_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) slot_status_r <= '0;
        else slot_status_r <= mnt_status[local_index];
      end

      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_mnt_status[local_index] == slot_status_r);
    end else begin : g_absent
      assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mnt_status[local_index] == '0);
    end
  end
`endif

endmodule
