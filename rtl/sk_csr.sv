module sk_csr
  import sk_pkg::*;
  import sk_csr_pkg::*;
#(
    parameter int PROFILES = 16,
    parameter int TREES = 4,
    parameter int LEAF_SIZE = 8,
    parameter int RULES = 32768,
    parameter int SPILL = 64,
    parameter int REGIONS = 2 * PROFILES,
    parameter int ROUTE_TABLES = 4,
    parameter int LANES = 1,
    parameter int LOST_W = $clog2(2 * (MAX_TREES * TREE_MEMS + 1) + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [CSR_ADDR_W-1:0] i_csr_awaddr,
    input  logic [           2:0] i_csr_awprot,
    input  logic                  i_csr_awvalid,
    output logic                  o_csr_awready,
    input  logic [          31:0] i_csr_wdata,
    input  logic [           3:0] i_csr_wstrb,
    input  logic                  i_csr_wvalid,
    output logic                  o_csr_wready,
    output logic [           1:0] o_csr_bresp,
    output logic                  o_csr_bvalid,
    input  logic                  i_csr_bready,
    input  logic [CSR_ADDR_W-1:0] i_csr_araddr,
    input  logic [           2:0] i_csr_arprot,
    input  logic                  i_csr_arvalid,
    output logic                  o_csr_arready,
    output logic [          31:0] o_csr_rdata,
    output logic [           1:0] o_csr_rresp,
    output logic                  o_csr_rvalid,
    input  logic                  i_csr_rready,

    output desc_write_t                             o_desc_write,
    output default_write_t                          o_default_write,
    output logic                [    PROFILE_W-1:0] o_default_select,
    input  action_t                                 i_default_staged,
    output fail_write_t                             o_fail_write,
    input  action_t                                 i_fail_action,
    output route_select_write_t                     o_route_select_write,
    input  route_select_t                           i_route_select_staged,
    output next_hop_write_t                         o_next_hop_write,
    input  logic                [   NEXT_HOP_W-1:0] i_next_hop_staged,
    output fail_hop_write_t                         o_fail_hop_write,
    input  logic                [   NEXT_HOP_W-1:0] i_fail_next_hop,
    output commit_req_t                             o_commit_req,
    input  commit_rsp_t                             i_commit_rsp,
    output bounds_write_t                           o_bounds_write,
    input  logic                                    i_bounds_done,
    input  logic                                    i_bounds_ok,
    output logic                [       TREE_W-1:0] o_region_pipeline,
    output logic                [     REGION_W-1:0] o_region_index,
    output mem_e                                    o_region_mem,
    input  bounds_t                                 i_region_bounds,
    input  region_state_e                           i_region_state,
    input  logic                [             15:0] i_region_pending,
    output spill_load_t                             o_spill_load,
    input  logic                                    i_spill_load_ok,
    output spill_disarm_t                           o_spill_disarm,
    output logic                [SPILL_INDEX_W-1:0] o_spill_select,
    input  logic                [             31:0] i_spill_state,
    input  logic                                    i_init_done,
    input  logic                                    i_update_idle,
    input  logic                [  KEY_COUNT_W-1:0] i_keys_accepted,
    input  result_events_t                          i_events             [LANES],
    input  logic                                    i_image_error,
    input  logic                [      EPOCH_W-1:0] i_epoch,
    output logic                                    o_irq,

    output logic                 o_scrub_enable,
    output logic [         15:0] o_scrub_interval,
    input  logic [         31:0] i_scrub_passes,
    output logic                 o_inject,
    output logic                 o_inject_arm,
    output logic [ MEM_ID_W-1:0] o_inject_mem_id,
    output logic [   LANE_W-1:0] o_inject_lane,
    output logic                 o_inject_two,
    output logic [INJ_POS_W-1:0] o_inject_pos0,
    output logic [INJ_POS_W-1:0] o_inject_pos1,
    input  logic                 i_inject_armed,
    input  logic                 i_corrected,
    input  logic                 i_corr_last_valid,
    input  logic [ MEM_ID_W-1:0] i_corr_last_mem_id,
    input  logic [    ROW_W-1:0] i_corr_last_row,
    input  logic [   LANE_W-1:0] i_corr_last_lane,
    output logic                 o_ue_pop,
    input  logic                 i_ue_head_valid,
    input  logic                 i_ue_head_scrub,
    input  logic [ MEM_ID_W-1:0] i_ue_head_mem_id,
    input  logic [    ROW_W-1:0] i_ue_head_row,
    input  logic [   LANE_W-1:0] i_ue_head_lane,
    input  logic [          3:0] i_ue_count,
    input  logic [         15:0] i_ue_lost,
    input  logic                 i_uncorrectable,
    input  logic                 i_log_overflow,
    input  logic [   LOST_W-1:0] i_lost_count,

    output logic                 o_snap,
    output logic [RULE_ID_W-1:0] o_snap_rule,
    input  logic                 i_snap_busy,
    input  logic                 i_snap_valid,
    input  logic [         31:0] i_snap_packets,
    input  logic [         39:0] i_snap_bytes,
    input  logic [          1:0] i_snap_flags,
    input  logic                 i_stats_saturated,

    output meter_cmd_t                   o_meter_cmd,
    input  logic                         i_meter_cmd_ready,
    input  meter_cmd_rsp_t               i_meter_cmd_rsp,
    output meter_profile_t               o_meter_profiles    [METER_PROFILES],
    output logic                         o_meter_apply,
    input  logic                         i_meter_apply_ready,
    input  logic           [METER_W-1:0] i_meter_peak_clock  [METER_PROFILES],
    input  logic           [METER_W-1:0] i_meter_commit_clock[METER_PROFILES],
    output logic                         o_meter_sweep_enable,
    input  logic           [       31:0] i_meter_sweep_passes
);

  localparam int DATA_W = 32;
  localparam int DESC_HIGH_W = DESC_W - DATA_W;
  localparam int HALF_W = 16;
  localparam int MEM_W = $bits(mem_e);
  localparam int INTERVAL_W = 16;

  // field positions in the command words
  localparam int TREE_LSB = 8;
  localparam int OWNER_LSB = 8;
  localparam int MEM_LSB = 12;
  localparam int SPILL_FLAG = 16;
  localparam int UPPER_LSB = 16;
  localparam int TWO_BIT = 16;
  localparam int INJECT_LANE_BIT = 20;
  localparam int VALID_BIT = 31;
  localparam int ENABLE_BIT = 0;

  function automatic logic region_in_range(logic [REGION_W-1:0] index, logic [TREE_W-1:0] pipeline,
                                           logic [MEM_W-1:0] mem);
    return 32'(index) < REGIONS && 32'(pipeline) < TREES && mem <= MEM_ACTION;
  endfunction

  // staged and selected values
  logic [INT_BITS-1:0] int_status_r;
  logic [INT_BITS-1:0] int_enable_r;
  logic irq_r;
  logic [DATA_W-1:0] desc_low_r;
  logic [DESC_HIGH_W-1:0] desc_high_r;
  logic [REGION_W-1:0] region_index_r;
  logic [TREE_W-1:0] region_pipeline_r;
  logic [MEM_W-1:0] region_mem_r;
  logic region_selected_r;
  logic [DATA_W-1:0] spill_stage_r[SPILL_STAGE_WORDS];
  logic [SPILL_INDEX_W-1:0] spill_select_r;
  commit_code_e commit_code_r;
  logic [HALF_W-1:0] commit_refusals_r;
  logic scrub_enable_r;
  logic [INTERVAL_W-1:0] scrub_interval_r;
  logic [MEM_ID_W-1:0] inject_mem_id_r;
  logic inject_two_r;
  logic [LANE_W-1:0] inject_lane_r;
  logic [INJ_POS_W-1:0] inject_pos0_r;
  logic [INJ_POS_W-1:0] inject_pos1_r;

  // write channel
  logic write_fire;
  logic write_done;
  reg_e write_reg;
  logic [CSR_WORD_W-1:0] write_word;
  logic [DATA_W-1:0] write_data;
  logic commit_start;
  logic bounds_start;
  logic load_start;
  logic commit_done;
  logic commit_refused;
  logic meter_start;
  logic meter_error;

  sk_csr_write #(
      .PROFILES    (PROFILES),
      .TREES       (TREES),
      .RULES       (RULES),
      .SPILL       (SPILL),
      .ROUTE_TABLES(ROUTE_TABLES)
  ) u_write (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_csr_awaddr     (i_csr_awaddr),
      .i_csr_awvalid    (i_csr_awvalid),
      .o_csr_awready    (o_csr_awready),
      .i_csr_wdata      (i_csr_wdata),
      .i_csr_wstrb      (i_csr_wstrb),
      .i_csr_wvalid     (i_csr_wvalid),
      .o_csr_wready     (o_csr_wready),
      .o_csr_bresp      (o_csr_bresp),
      .o_csr_bvalid     (o_csr_bvalid),
      .i_csr_bready     (i_csr_bready),
      .i_region_selected(region_selected_r),
      .i_commit_rsp     (i_commit_rsp),
      .i_bounds_done    (i_bounds_done),
      .i_bounds_ok      (i_bounds_ok),
      .i_spill_load_ok  (i_spill_load_ok),
      .i_snap_busy      (i_snap_busy),
      .i_meter_done     (i_meter_cmd_rsp.done),
      .i_meter_error    (meter_error),
      .i_apply_ready    (i_meter_apply_ready),
      .o_fire           (write_fire),
      .o_done           (write_done),
      .o_reg            (write_reg),
      .o_word           (write_word),
      .o_data           (write_data),
      .o_commit_start   (commit_start),
      .o_bounds_start   (bounds_start),
      .o_load_start     (load_start),
      .o_commit_done    (commit_done),
      .o_commit_refused (commit_refused),
      .o_snap           (o_snap),
      .o_meter_start    (meter_start),
      .o_apply          (o_meter_apply)
  );

  assign o_snap_rule = write_data[RULE_ID_W-1:0];

  // The selection, interrupt and descriptor data registers are written at the
  // handshake from a decode of their own address, because the units, the
  // interrupt and the read port see them in the next cycle.
  logic [CSR_WORD_W-1:0] port_word;
  logic port_write;

  assign port_word  = i_csr_awaddr[CSR_ADDR_W-1:CSR_WORD_LSB];
  assign port_write = write_fire && i_csr_wstrb == 4'hF;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      desc_low_r <= '0;
      desc_high_r <= '0;
      region_index_r <= '0;
      region_pipeline_r <= '0;
      region_mem_r <= '0;
      region_selected_r <= region_in_range('0, '0, '0);
      spill_select_r <= '0;
      scrub_enable_r <= 1'b0;
      scrub_interval_r <= '0;
      inject_mem_id_r <= '0;
      inject_two_r <= 1'b0;
      inject_lane_r <= '0;
      inject_pos0_r <= '0;
      inject_pos1_r <= '0;
    end else if (port_write) begin
      if (word_is(port_word, CSR_DESC_DATA0)) desc_low_r <= i_csr_wdata;
      if (word_is(port_word, CSR_DESC_DATA1)) desc_high_r <= i_csr_wdata[DESC_HIGH_W-1:0];
      if (word_is(port_word, CSR_REGION_SELECT)) begin
        region_index_r <= i_csr_wdata[REGION_W-1:0];
        region_pipeline_r <= i_csr_wdata[TREE_LSB+:TREE_W];
        region_mem_r <= i_csr_wdata[MEM_LSB+:MEM_W];
        region_selected_r <= region_in_range(
            i_csr_wdata[REGION_W-1:0], i_csr_wdata[TREE_LSB+:TREE_W], i_csr_wdata[MEM_LSB+:MEM_W]
        );
      end
      if (word_is(port_word, CSR_SPILL_SELECT)) spill_select_r <= i_csr_wdata[SPILL_INDEX_W-1:0];
      if (word_is(port_word, CSR_SCRUB_CONTROL)) begin
        scrub_enable_r   <= i_csr_wdata[ENABLE_BIT];
        scrub_interval_r <= i_csr_wdata[UPPER_LSB+:INTERVAL_W];
      end
      if (word_is(port_word, CSR_INJECT)) begin
        inject_mem_id_r <= i_csr_wdata[MEM_ID_W-1:0];
        inject_two_r <= i_csr_wdata[TWO_BIT];
        inject_lane_r <= LANE_W'((LANES > 1) && i_csr_wdata[INJECT_LANE_BIT]);
      end
      if (word_is(port_word, CSR_INJECT_POS)) begin
        inject_pos0_r <= i_csr_wdata[INJ_POS_W-1:0];
        inject_pos1_r <= i_csr_wdata[UPPER_LSB+:INJ_POS_W];
      end
    end
  end

  assign o_scrub_enable   = scrub_enable_r;
  assign o_scrub_interval = scrub_interval_r;

  // spill staging words, from the decoded write
  logic [CSR_STAGE_INDEX_W-1:0] stage_index;
  logic stage_write;

  assign stage_index = write_word[CSR_STAGE_INDEX_W-1:0];
  assign stage_write = write_done && write_reg == REG_SPILL_STAGE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int word = 0; word < SPILL_STAGE_WORDS; word++) spill_stage_r[word] <= '0;
    end else if (stage_write) begin
      spill_stage_r[stage_index] <= write_data;
    end
  end

  // route forms of DESC_WRITE and COMMIT
  logic route_form;
  logic [ROUTE_TABLE_W-1:0] route_table;

  assign route_form  = write_data[CSR_ROUTE_FORM];
  assign route_table = write_data[CSR_ROUTE_TABLE_LSB+:ROUTE_TABLE_W];

  // commands, valid in the decode cycle
  always_comb begin
    o_desc_write.valid = write_done && write_reg == REG_DESC_WRITE;
    o_desc_write.route = route_form;
    o_desc_write.route_table = route_form ? route_table : '0;
    o_desc_write.profile = route_form ? '0 : write_data[PROFILE_W-1:0];
    o_desc_write.tree = route_form ? '0 : write_data[TREE_LSB+:TREE_W];
    o_desc_write.descriptor = {desc_high_r, desc_low_r};

    o_default_write.valid = write_done && write_reg == REG_DEFAULT_ACTION;
    o_default_write.profile = write_word[PROFILE_W-1:0];
    o_default_write.action = write_data[ACTION_DATA_W-1:0];

    o_fail_write.valid = write_done && write_reg == REG_FAIL_ACTION;
    o_fail_write.action = write_data[ACTION_DATA_W-1:0];

    o_route_select_write.valid = write_done && write_reg == REG_ROUTE_SELECT;
    o_route_select_write.profile = write_word[PROFILE_W-1:0];
    o_route_select_write.select = select_from_word(write_data);

    o_next_hop_write.valid = write_done && write_reg == REG_DEFAULT_NEXT_HOP;
    o_next_hop_write.profile = write_word[PROFILE_W-1:0];
    o_next_hop_write.next_hop = write_data[NEXT_HOP_W-1:0];

    o_fail_hop_write.valid = write_done && write_reg == REG_FAIL_NEXT_HOP;
    o_fail_hop_write.next_hop = write_data[NEXT_HOP_W-1:0];

    o_commit_req.valid = commit_start;
    o_commit_req.route = route_form;
    o_commit_req.route_table = route_form ? route_table : '0;
    o_commit_req.profile = route_form ? '0 : write_data[PROFILE_W-1:0];
    o_commit_req.tree_mask = route_form ? '0 : write_data[TREE_LSB+:MAX_TREES];
    o_commit_req.spill = !route_form && write_data[SPILL_FLAG];

    o_bounds_write.valid = bounds_start;
    o_bounds_write.pipeline = region_pipeline_r;
    o_bounds_write.region = region_index_r;
    o_bounds_write.mem = mem_e'(region_mem_r);
    o_bounds_write.bounds = write_data;

    o_spill_load.valid = load_start;
    o_spill_load.entry = write_data[SPILL_INDEX_W-1:0];
    o_spill_load.owner = write_data[OWNER_LSB+:PROFILE_W];
    for (int word = 0; word < SPILL_STAGE_WORDS; word++) begin
      o_spill_load.data[word*DATA_W+:DATA_W] = spill_stage_r[word];
    end

    o_spill_disarm.valid = write_done && write_reg == REG_SPILL_DISARM;
    o_spill_disarm.entry = write_data[SPILL_INDEX_W-1:0];

    o_inject = write_done && write_reg == REG_INJECT;
    o_inject_arm = write_data[VALID_BIT];
    o_inject_mem_id = write_data[MEM_ID_W-1:0];
    o_inject_two = write_data[TWO_BIT];
    o_inject_lane = LANE_W'((LANES > 1) && write_data[INJECT_LANE_BIT]);
    o_inject_pos0 = inject_pos0_r;
    o_inject_pos1 = inject_pos1_r;
  end

  assign o_region_pipeline = region_pipeline_r;
  assign o_region_index = region_index_r;
  assign o_region_mem = mem_e'(region_mem_r);
  assign o_spill_select = spill_select_r;

  // commit status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      commit_code_r <= COMMIT_OK;
      commit_refusals_r <= '0;
    end else if (commit_done) begin
      commit_code_r <= i_commit_rsp.code;
      if (commit_refused && commit_refusals_r != '1) commit_refusals_r <= commit_refusals_r + 1'b1;
    end
  end

  // interrupts, a new event wins over a clear in the same cycle
  logic [INT_BITS-1:0] int_set;
  logic [INT_BITS-1:0] int_clear;
  logic [INT_BITS-1:0] int_status_nxt;
  logic [INT_BITS-1:0] int_enable_nxt;

  always_comb begin
    int_set = '0;
    int_set[INT_COMMIT_REFUSED] = commit_refused;
    int_set[INT_IMAGE_ERROR] = i_image_error;
    int_set[INT_UNCORRECTABLE] = i_uncorrectable;
    int_set[INT_LOG_OVERFLOW] = i_log_overflow;
    int_set[INT_STATS_SATURATED] = i_stats_saturated;
    int_clear = (port_write && word_is(port_word, CSR_INT_STATUS)) ? i_csr_wdata[INT_BITS-1:0] : '0;
    int_status_nxt = (int_status_r & ~int_clear) | int_set;
    int_enable_nxt = (port_write && word_is(port_word, CSR_INT_ENABLE)) ?
        i_csr_wdata[INT_BITS-1:0] : int_enable_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      int_status_r <= '0;
      int_enable_r <= '0;
      irq_r <= 1'b0;
    end else begin
      int_status_r <= int_status_nxt;
      int_enable_r <= int_enable_nxt;
      irq_r <= |(int_status_nxt & int_enable_nxt);
    end
  end

  assign o_irq = irq_r;

  // meter command, profiles and control
  reg_e meter_read_reg;
  logic [RATE_CLASS_W-1:0] meter_read_profile;
  logic [DATA_W-1:0] meter_read_data;

  sk_csr_meter u_meter (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_port_write  (port_write),
      .i_port_word   (port_word),
      .i_port_data   (i_csr_wdata),
      .i_cmd_start   (meter_start),
      .i_cmd_data    (write_data),
      .o_cmd         (o_meter_cmd),
      .i_cmd_ready   (i_meter_cmd_ready),
      .i_cmd_rsp     (i_meter_cmd_rsp),
      .o_cmd_error   (meter_error),
      .o_profiles    (o_meter_profiles),
      .i_peak_clock  (i_meter_peak_clock),
      .i_commit_clock(i_meter_commit_clock),
      .o_sweep_enable(o_meter_sweep_enable),
      .i_sweep_passes(i_meter_sweep_passes),
      .i_read_reg    (meter_read_reg),
      .i_read_profile(meter_read_profile),
      .o_read_data   (meter_read_data)
  );

  // event counters
  logic [CSR_COUNTER_INDEX_W-1:0] counter_select;
  logic [DATA_W-1:0] counter_value;

  sk_csr_counters #(
      .LANES (LANES),
      .LOST_W(LOST_W)
  ) u_counters (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_keys_accepted (i_keys_accepted),
      .i_events        (i_events),
      .i_corrected     (i_corrected),
      .i_image_error   (i_image_error),
      .i_commit_refused(commit_refused),
      .i_lost_count    (i_lost_count),
      .i_select        (counter_select),
      .o_value         (counter_value)
  );

  // a staging word being written in this cycle is forwarded, so a read sees every earlier write
  logic [CSR_STAGE_INDEX_W-1:0] read_stage_index;
  logic [DATA_W-1:0] stage_word;

  assign stage_word = (stage_write && stage_index == read_stage_index) ? write_data :
      spill_stage_r[read_stage_index];

  // read channel
  sk_csr_read #(
      .PROFILES    (PROFILES),
      .TREES       (TREES),
      .LEAF_SIZE   (LEAF_SIZE),
      .RULES       (RULES),
      .SPILL       (SPILL),
      .REGIONS     (REGIONS),
      .ROUTE_TABLES(ROUTE_TABLES),
      .LANES       (LANES)
  ) u_read (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_csr_araddr         (i_csr_araddr),
      .i_csr_arvalid        (i_csr_arvalid),
      .o_csr_arready        (o_csr_arready),
      .o_csr_rdata          (o_csr_rdata),
      .o_csr_rresp          (o_csr_rresp),
      .o_csr_rvalid         (o_csr_rvalid),
      .i_csr_rready         (i_csr_rready),
      .o_default_select     (o_default_select),
      .o_stage_select       (read_stage_index),
      .o_counter_select     (counter_select),
      .o_meter_reg          (meter_read_reg),
      .o_meter_profile      (meter_read_profile),
      .o_ue_pop             (o_ue_pop),
      .i_init_done          (i_init_done),
      .i_update_idle        (i_update_idle),
      .i_int_status         (int_status_r),
      .i_int_enable         (int_enable_r),
      .i_fail_action        (i_fail_action),
      .i_fail_next_hop      (i_fail_next_hop),
      .i_commit_code        (commit_code_r),
      .i_commit_refusals    (commit_refusals_r),
      .i_desc_low           (desc_low_r),
      .i_desc_high          (desc_high_r),
      .i_region_index       (region_index_r),
      .i_region_pipeline    (region_pipeline_r),
      .i_region_mem         (region_mem_r),
      .i_region_selected    (region_selected_r),
      .i_region_bounds      (i_region_bounds),
      .i_region_state       (i_region_state),
      .i_region_pending     (i_region_pending),
      .i_stage_word         (stage_word),
      .i_spill_select       (spill_select_r),
      .i_spill_state        (i_spill_state),
      .i_default_staged     (i_default_staged),
      .i_route_select_staged(i_route_select_staged),
      .i_next_hop_staged    (i_next_hop_staged),
      .i_counter_value      (counter_value),
      .i_scrub_enable       (scrub_enable_r),
      .i_scrub_interval     (scrub_interval_r),
      .i_scrub_passes       (i_scrub_passes),
      .i_inject_mem_id      (inject_mem_id_r),
      .i_inject_two         (inject_two_r),
      .i_inject_lane        (inject_lane_r),
      .i_inject_armed       (i_inject_armed),
      .i_inject_pos0        (inject_pos0_r),
      .i_inject_pos1        (inject_pos1_r),
      .i_corr_last_valid    (i_corr_last_valid),
      .i_corr_last_mem_id   (i_corr_last_mem_id),
      .i_corr_last_row      (i_corr_last_row),
      .i_corr_last_lane     (i_corr_last_lane),
      .i_ue_head_valid      (i_ue_head_valid),
      .i_ue_head_scrub      (i_ue_head_scrub),
      .i_ue_head_mem_id     (i_ue_head_mem_id),
      .i_ue_head_row        (i_ue_head_row),
      .i_ue_head_lane       (i_ue_head_lane),
      .i_ue_count           (i_ue_count),
      .i_ue_lost            (i_ue_lost),
      .i_snap_busy          (i_snap_busy),
      .i_snap_valid         (i_snap_valid),
      .i_snap_packets       (i_snap_packets),
      .i_snap_bytes         (i_snap_bytes),
      .i_snap_flags         (i_snap_flags),
      .i_meter_data         (meter_read_data)
  );

  // protection bits and the epoch are not shown, and only the low word bits index
  logic unused_inputs;
  assign unused_inputs = ^{i_csr_awprot, i_csr_arprot, i_epoch, write_word[CSR_WORD_W-1:PROFILE_W]};

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_ready_low_in_reset :
  assert property (@(posedge i_clk) disable iff (1'b0)
      !i_rst_n |-> !o_csr_awready && !o_csr_wready && !o_csr_arready && !o_csr_bvalid &&
      !o_csr_rvalid);

  a_no_write_before_apply :
  assert property (i_rst_n && commit_done |=> !(o_desc_write.valid || o_default_write.valid ||
      o_fail_write.valid || o_commit_req.valid || o_bounds_write.valid || o_spill_load.valid ||
      o_spill_disarm.valid || o_inject || o_snap || o_route_select_write.valid ||
      o_next_hop_write.valid || o_fail_hop_write.valid || meter_start || o_meter_apply));

  a_one_command :
  assert property ($onehot0(
      {
        o_desc_write.valid,
        o_default_write.valid,
        o_fail_write.valid,
        o_route_select_write.valid,
        o_next_hop_write.valid,
        o_fail_hop_write.valid,
        o_commit_req.valid,
        o_bounds_write.valid,
        o_spill_load.valid,
        o_spill_disarm.valid,
        o_inject,
        o_snap,
        meter_start,
        o_meter_apply
      }
  ));

  a_irq_matches :
  assert property (o_irq == |(int_status_r & int_enable_r));

  // the fail values reach the root in the cycle their B is first offered
  a_fail_with_b :
  assert property (o_fail_write.valid || o_fail_hop_write.valid |-> o_csr_bvalid);

  // route commands name only tables that exist, and no profile
  a_route_desc_in_range :
  assert property (o_desc_write.valid && o_desc_write.route |->
      32'(o_desc_write.route_table) < ROUTE_TABLES && o_desc_write.profile == '0 &&
      o_desc_write.tree == '0);

  a_route_commit_form :
  assert property (o_commit_req.valid && o_commit_req.route |->
      o_commit_req.profile == '0 && o_commit_req.tree_mask == '0 && !o_commit_req.spill);

  a_route_select_in_range :
  assert property (o_route_select_write.valid |-> 32'(o_route_select_write.profile) < PROFILES &&
      (!o_route_select_write.select.ipv4_enable ||
       32'(o_route_select_write.select.ipv4_table) < ROUTE_TABLES) &&
      (!o_route_select_write.select.ipv6_enable ||
       32'(o_route_select_write.select.ipv6_table) < ROUTE_TABLES));

  a_next_hop_in_range :
  assert property (o_next_hop_write.valid |-> 32'(o_next_hop_write.profile) < PROFILES);

  // one lane has no injection lane
  if (LANES == 1) begin : g_single_lane
    a_inject_lane_zero :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_inject_lane == '0 && inject_lane_r == '0);
  end

  a_region_selected_matches :
  assert property (region_selected_r == region_in_range(
      region_index_r, region_pipeline_r, region_mem_r
  ));
`endif

endmodule
