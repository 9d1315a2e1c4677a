module sk_csr
  import sk_pkg::*;
#(
    parameter int PROFILES = 16,
    parameter int TREES = 4,
    parameter int LEAF_SIZE = 8,
    parameter int RULES = 32768,
    parameter int SPILL = 64,
    parameter int REGIONS = 2 * PROFILES,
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

    output desc_write_t                        o_desc_write,
    output default_write_t                     o_default_write,
    output logic           [    PROFILE_W-1:0] o_default_select,
    input  action_t                            i_default_staged,
    output fail_write_t                        o_fail_write,
    input  action_t                            i_fail_action,
    output commit_req_t                        o_commit_req,
    input  commit_rsp_t                        i_commit_rsp,
    output bounds_write_t                      o_bounds_write,
    input  logic                               i_bounds_done,
    input  logic                               i_bounds_ok,
    output logic           [       TREE_W-1:0] o_region_pipeline,
    output logic           [     REGION_W-1:0] o_region_index,
    output mem_e                               o_region_mem,
    input  bounds_t                            i_region_bounds,
    input  region_state_e                      i_region_state,
    input  logic           [             15:0] i_region_pending,
    output spill_load_t                        o_spill_load,
    input  logic                               i_spill_load_ok,
    output spill_disarm_t                      o_spill_disarm,
    output logic           [SPILL_INDEX_W-1:0] o_spill_select,
    input  logic           [             31:0] i_spill_state,
    input  logic                               i_init_done,
    input  logic                               i_update_idle,
    input  logic                               i_key_accepted,
    input  result_events_t                     i_events,
    input  logic                               i_image_error,
    input  logic           [      EPOCH_W-1:0] i_epoch,
    output logic                               o_irq,

    output logic                 o_scrub_enable,
    output logic [         15:0] o_scrub_interval,
    input  logic [         31:0] i_scrub_passes,
    output logic                 o_inject,
    output logic                 o_inject_arm,
    output logic [ MEM_ID_W-1:0] o_inject_mem_id,
    output logic                 o_inject_two,
    output logic [INJ_POS_W-1:0] o_inject_pos0,
    output logic [INJ_POS_W-1:0] o_inject_pos1,
    input  logic                 i_inject_armed,
    input  logic                 i_corrected,
    input  logic                 i_corr_last_valid,
    input  logic [ MEM_ID_W-1:0] i_corr_last_mem_id,
    input  logic [    ROW_W-1:0] i_corr_last_row,
    output logic                 o_ue_pop,
    input  logic                 i_ue_head_valid,
    input  logic                 i_ue_head_scrub,
    input  logic [ MEM_ID_W-1:0] i_ue_head_mem_id,
    input  logic [    ROW_W-1:0] i_ue_head_row,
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
    input  logic                 i_stats_saturated
);

  localparam int DATA_W = 32;
  localparam int STROBE_W = DATA_W / 8;
  localparam int WORD_LSB = 2;
  localparam int WORD_W = CSR_ADDR_W - WORD_LSB;
  localparam int STAGE_INDEX_W = $clog2(SPILL_STAGE_WORDS);
  localparam int COUNTER_INDEX_W = 4;
  localparam int DESC_HIGH_W = DESC_W - DATA_W;
  localparam int HALF_W = 16;
  localparam int RESP_W = 2;
  localparam int MEM_W = $bits(mem_e);
  localparam int INTERVAL_W = 16;
  localparam int BYTES_HIGH_W = 8;
  localparam int FLAGS_W = 2;
  localparam int LOG_COUNT_W = 4;

  // field positions in the command and status words
  localparam int TREE_LSB = 8;
  localparam int OWNER_LSB = 8;
  localparam int MEM_LSB = 12;
  localparam int SPILL_FLAG = 16;
  localparam int UPPER_LSB = 16;
  localparam int TWO_BIT = 16;
  localparam int SCRUB_BIT = 30;
  localparam int VALID_BIT = 31;
  localparam int ENABLE_BIT = 0;
  localparam int BUSY_BIT = 0;
  localparam int HELD_BIT = 1;

  typedef enum logic [5:0] {
    REG_NONE,
    REG_ID,
    REG_CONFIG0,
    REG_CONFIG1,
    REG_STATUS,
    REG_INT_STATUS,
    REG_INT_ENABLE,
    REG_FAIL_ACTION,
    REG_COMMIT,
    REG_COMMIT_STATUS,
    REG_DESC_DATA0,
    REG_DESC_DATA1,
    REG_DESC_WRITE,
    REG_REGION_SELECT,
    REG_REGION_BOUNDS,
    REG_REGION_STATE,
    REG_SPILL_STAGE,
    REG_SPILL_LOAD,
    REG_SPILL_DISARM,
    REG_SPILL_SELECT,
    REG_SPILL_STATE,
    REG_DEFAULT_ACTION,
    REG_COUNTER,
    REG_SCRUB_CONTROL,
    REG_SCRUB_PASSES,
    REG_INJECT,
    REG_INJECT_POS,
    REG_CORR_LAST,
    REG_UE_LOG,
    REG_UE_LOG_STATUS,
    REG_STATS_CMD,
    REG_STATS_STATUS,
    REG_STATS_PACKETS,
    REG_STATS_BYTES_LO,
    REG_STATS_BYTES_HI,
    REG_STATS_FLAGS
  } reg_e;

  // register map, decoded on the word address
  function automatic logic word_is(logic [WORD_W-1:0] word, logic [CSR_ADDR_W-1:0] offset);
    return word == WORD_W'(offset >> WORD_LSB);
  endfunction

  function automatic logic counter_mapped(logic [COUNTER_INDEX_W-1:0] index);
    return 32'(index) < COUNTERS;
  endfunction

  function automatic reg_e decode(logic [WORD_W-1:0] word);
    reg_e register;
    register = REG_NONE;
    if (word_is(word, CSR_ID)) register = REG_ID;
    if (word_is(word, CSR_CONFIG0)) register = REG_CONFIG0;
    if (word_is(word, CSR_CONFIG1)) register = REG_CONFIG1;
    if (word_is(word, CSR_STATUS)) register = REG_STATUS;
    if (word_is(word, CSR_INT_STATUS)) register = REG_INT_STATUS;
    if (word_is(word, CSR_INT_ENABLE)) register = REG_INT_ENABLE;
    if (word_is(word, CSR_FAIL_ACTION)) register = REG_FAIL_ACTION;
    if (word_is(word, CSR_COMMIT)) register = REG_COMMIT;
    if (word_is(word, CSR_COMMIT_STATUS)) register = REG_COMMIT_STATUS;
    if (word_is(word, CSR_DESC_DATA0)) register = REG_DESC_DATA0;
    if (word_is(word, CSR_DESC_DATA1)) register = REG_DESC_DATA1;
    if (word_is(word, CSR_DESC_WRITE)) register = REG_DESC_WRITE;
    if (word_is(word, CSR_REGION_SELECT)) register = REG_REGION_SELECT;
    if (word_is(word, CSR_REGION_BOUNDS)) register = REG_REGION_BOUNDS;
    if (word_is(word, CSR_REGION_STATE)) register = REG_REGION_STATE;
    if ((word >> STAGE_INDEX_W) == (WORD_W'(CSR_SPILL_STAGE >> WORD_LSB) >> STAGE_INDEX_W)) begin
      register = REG_SPILL_STAGE;
    end
    if (word_is(word, CSR_SPILL_LOAD)) register = REG_SPILL_LOAD;
    if (word_is(word, CSR_SPILL_DISARM)) register = REG_SPILL_DISARM;
    if (word_is(word, CSR_SPILL_SELECT)) register = REG_SPILL_SELECT;
    if (word_is(word, CSR_SPILL_STATE)) register = REG_SPILL_STATE;
    if ((word >> PROFILE_W) == (WORD_W'(CSR_DEFAULT_ACTION >> WORD_LSB) >> PROFILE_W)) begin
      register = REG_DEFAULT_ACTION;
    end
    if ((word >> COUNTER_INDEX_W) == (WORD_W'(CSR_COUNTERS >> WORD_LSB) >> COUNTER_INDEX_W) &&
        counter_mapped(
            word[COUNTER_INDEX_W-1:0]
        )) begin
      register = REG_COUNTER;
    end
    if (word_is(word, CSR_SCRUB_CONTROL)) register = REG_SCRUB_CONTROL;
    if (word_is(word, CSR_SCRUB_PASSES)) register = REG_SCRUB_PASSES;
    if (word_is(word, CSR_INJECT)) register = REG_INJECT;
    if (word_is(word, CSR_INJECT_POS)) register = REG_INJECT_POS;
    if (word_is(word, CSR_CORR_LAST)) register = REG_CORR_LAST;
    if (word_is(word, CSR_UE_LOG)) register = REG_UE_LOG;
    if (word_is(word, CSR_UE_LOG_STATUS)) register = REG_UE_LOG_STATUS;
    if (word_is(word, CSR_STATS_CMD)) register = REG_STATS_CMD;
    if (word_is(word, CSR_STATS_STATUS)) register = REG_STATS_STATUS;
    if (word_is(word, CSR_STATS_PACKETS)) register = REG_STATS_PACKETS;
    if (word_is(word, CSR_STATS_BYTES_LO)) register = REG_STATS_BYTES_LO;
    if (word_is(word, CSR_STATS_BYTES_HI)) register = REG_STATS_BYTES_HI;
    if (word_is(word, CSR_STATS_FLAGS)) register = REG_STATS_FLAGS;
    return register;
  endfunction

  function automatic logic read_only(reg_e register);
    return register inside {REG_ID, REG_CONFIG0, REG_CONFIG1, REG_STATUS, REG_COMMIT_STATUS,
                            REG_REGION_STATE, REG_SPILL_STATE, REG_COUNTER, REG_SCRUB_PASSES,
                            REG_CORR_LAST, REG_UE_LOG, REG_UE_LOG_STATUS, REG_STATS_STATUS,
                            REG_STATS_PACKETS, REG_STATS_BYTES_LO, REG_STATS_BYTES_HI,
                            REG_STATS_FLAGS};
  endfunction

  function automatic logic write_only(reg_e register);
    return register inside {REG_COMMIT, REG_DESC_WRITE, REG_SPILL_LOAD, REG_SPILL_DISARM,
                            REG_STATS_CMD};
  endfunction

  function automatic logic profile_in_range(logic [PROFILE_W-1:0] profile);
    return 32'(profile) < PROFILES;
  endfunction

  function automatic logic region_in_range(logic [REGION_W-1:0] index, logic [TREE_W-1:0] pipeline,
                                           logic [MEM_W-1:0] mem);
    return 32'(index) < REGIONS && 32'(pipeline) < TREES && mem <= MEM_ACTION;
  endfunction

  // write channel state
  logic bvalid_r;
  logic [RESP_W-1:0] bresp_r;
  logic commit_wait_r;
  logic bounds_wait_r;
  logic stats_wait_r;

  // write taken at the handshake, decoded in the next cycle
  logic write_valid_r;
  logic [WORD_W-1:0] write_word_r;
  logic [DATA_W-1:0] write_data_r;
  logic [STROBE_W-1:0] write_strobe_r;

  // staged and selected values
  logic [INT_BITS-1:0] int_status_r;
  logic [INT_BITS-1:0] int_enable_r;
  logic irq_r;
  logic [DATA_W-1:0] desc_low_r;
  logic [DESC_HIGH_W-1:0] desc_high_r;
  logic [REGION_W-1:0] region_index_r;
  logic [TREE_W-1:0] region_pipeline_r;
  logic [MEM_W-1:0] region_mem_r;
  logic [DATA_W-1:0] spill_stage_r[SPILL_STAGE_WORDS];
  logic [SPILL_INDEX_W-1:0] spill_select_r;
  commit_code_e commit_code_r;
  logic [HALF_W-1:0] commit_refusals_r;
  logic scrub_enable_r;
  logic [INTERVAL_W-1:0] scrub_interval_r;
  logic [MEM_ID_W-1:0] inject_mem_id_r;
  logic inject_two_r;
  logic [INJ_POS_W-1:0] inject_pos0_r;
  logic [INJ_POS_W-1:0] inject_pos1_r;

  // read channel state
  logic ar_valid_r;
  logic [CSR_ADDR_W-1:0] ar_addr_r;
  logic rvalid_r;
  logic [DATA_W-1:0] rdata_r;
  logic [RESP_W-1:0] rresp_r;

  logic write_slot_free;
  logic write_fire;
  reg_e write_reg;
  logic write_full;
  logic commit_wait;
  logic bounds_wait;
  logic stats_wait;
  logic commit_done;
  logic commit_refused;
  logic [RESP_W-1:0] commit_resp;
  logic region_selected_r;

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
          write_accept = region_selected_r;
          write_immediate = !region_selected_r;
          write_resp = region_selected_r ? RESP_OKAY : RESP_SLVERR;
        end
        REG_SPILL_LOAD: begin
          write_accept = 1'b1;
          write_immediate = 1'b0;
        end
        REG_DESC_WRITE: begin
          write_accept = profile_in_range(write_data_r[PROFILE_W-1:0]) &&
              32'(write_data_r[TREE_LSB+:TREE_W]) < TREES;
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
        REG_STATS_CMD: begin
          write_accept = 32'(write_data_r[RULE_ID_W-1:0]) < RULES;
          write_immediate = !write_accept;
          write_resp = write_accept ? RESP_OKAY : RESP_SLVERR;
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

  assign write_done = write_valid_r && write_accept;
  assign write_response = write_valid_r && write_immediate;
  assign commit_start = write_done && write_reg == REG_COMMIT;
  assign bounds_start = write_done && write_reg == REG_REGION_BOUNDS;
  assign load_start = write_done && write_reg == REG_SPILL_LOAD;
  assign stats_start = write_done && write_reg == REG_STATS_CMD;

  // a command in the decode cycle already counts as waiting
  assign commit_wait = commit_wait_r || commit_start;
  assign bounds_wait = bounds_wait_r || bounds_start;
  assign stats_wait = stats_wait_r || stats_start;

  // A snapshot command waits here while the previous one is still running, so
  // later writes queue behind it and execute in order.
  assign o_snap = stats_wait && !i_snap_busy;
  assign o_snap_rule = write_data_r[RULE_ID_W-1:0];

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
      (!b_pending || i_csr_bready);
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
      write_word_r   <= i_csr_awaddr[CSR_ADDR_W-1:WORD_LSB];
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

  always_comb begin
    bvalid_nxt = (b_pending || commit_done) && !i_csr_bready;
    bresp_nxt = o_csr_bresp;
    commit_wait_nxt = commit_wait && !i_commit_rsp.valid;
    bounds_wait_nxt = bounds_wait && !i_bounds_done;
    stats_wait_nxt = stats_wait && i_snap_busy;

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
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bvalid_r <= 1'b0;
      bresp_r <= RESP_OKAY;
      commit_wait_r <= 1'b0;
      bounds_wait_r <= 1'b0;
      stats_wait_r <= 1'b0;
    end else begin
      bvalid_r <= bvalid_nxt;
      bresp_r <= bresp_nxt;
      commit_wait_r <= commit_wait_nxt;
      bounds_wait_r <= bounds_wait_nxt;
      stats_wait_r <= stats_wait_nxt;
    end
  end

  // The selection, interrupt and descriptor data registers are written at the
  // handshake from a decode of their own address, because the units, the
  // interrupt and the read port see them in the next cycle.
  logic [WORD_W-1:0] port_word;
  logic port_write;

  assign port_word  = i_csr_awaddr[CSR_ADDR_W-1:WORD_LSB];
  assign port_write = write_fire && i_csr_wstrb == {STROBE_W{1'b1}};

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
  logic [STAGE_INDEX_W-1:0] stage_index;
  logic stage_write;

  assign stage_index = write_word_r[STAGE_INDEX_W-1:0];
  assign stage_write = write_done && write_reg == REG_SPILL_STAGE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int word = 0; word < SPILL_STAGE_WORDS; word++) spill_stage_r[word] <= '0;
    end else if (stage_write) begin
      spill_stage_r[stage_index] <= write_data_r;
    end
  end

  // commands, valid in the decode cycle
  always_comb begin
    o_desc_write.valid = write_done && write_reg == REG_DESC_WRITE;
    o_desc_write.profile = write_data_r[PROFILE_W-1:0];
    o_desc_write.tree = write_data_r[TREE_LSB+:TREE_W];
    o_desc_write.descriptor = {desc_high_r, desc_low_r};

    o_default_write.valid = write_done && write_reg == REG_DEFAULT_ACTION;
    o_default_write.profile = write_word_r[PROFILE_W-1:0];
    o_default_write.action = write_data_r[ACTION_DATA_W-1:0];

    o_fail_write.valid = write_done && write_reg == REG_FAIL_ACTION;
    o_fail_write.action = write_data_r[ACTION_DATA_W-1:0];

    o_commit_req.valid = commit_start;
    o_commit_req.profile = write_data_r[PROFILE_W-1:0];
    o_commit_req.tree_mask = write_data_r[TREE_LSB+:MAX_TREES];
    o_commit_req.spill = write_data_r[SPILL_FLAG];

    o_bounds_write.valid = bounds_start;
    o_bounds_write.pipeline = region_pipeline_r;
    o_bounds_write.region = region_index_r;
    o_bounds_write.mem = mem_e'(region_mem_r);
    o_bounds_write.bounds = write_data_r;

    o_spill_load.valid = load_start;
    o_spill_load.entry = write_data_r[SPILL_INDEX_W-1:0];
    o_spill_load.owner = write_data_r[OWNER_LSB+:PROFILE_W];
    for (int word = 0; word < SPILL_STAGE_WORDS; word++) begin
      o_spill_load.data[word*DATA_W+:DATA_W] = spill_stage_r[word];
    end

    o_spill_disarm.valid = write_done && write_reg == REG_SPILL_DISARM;
    o_spill_disarm.entry = write_data_r[SPILL_INDEX_W-1:0];

    o_inject = write_done && write_reg == REG_INJECT;
    o_inject_arm = write_data_r[VALID_BIT];
    o_inject_mem_id = write_data_r[MEM_ID_W-1:0];
    o_inject_two = write_data_r[TWO_BIT];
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

  // event counters
  logic [DATA_W-1:0] counter_value;

  sk_csr_counters #(
      .LOST_W(LOST_W)
  ) u_counters (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_key_accepted  (i_key_accepted),
      .i_events        (i_events),
      .i_corrected     (i_corrected),
      .i_image_error   (i_image_error),
      .i_commit_refused(commit_refused),
      .i_lost_count    (i_lost_count),
      .i_select        (ar_addr_r[WORD_LSB+:COUNTER_INDEX_W]),
      .o_value         (counter_value)
  );

  // protection bits and the epoch are not shown, and byte offsets are dropped
  logic unused_inputs;
  assign unused_inputs = ^{
    i_csr_awprot, i_csr_arprot, i_csr_awaddr[WORD_LSB-1:0], ar_addr_r[WORD_LSB-1:0], i_epoch
  };

  // read channel: address stage, then data stage
  logic read_advance;
  logic read_fire;

  assign read_advance = !rvalid_r || i_csr_rready;
  assign o_csr_arready = i_rst_n && (!ar_valid_r || read_advance);
  assign read_fire = o_csr_arready && i_csr_arvalid;

  assign o_default_select = ar_addr_r[WORD_LSB+:PROFILE_W];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_valid_r <= '0;
    end else if (read_fire) begin
      ar_valid_r <= 1'b1;
    end else if (read_advance) begin
      ar_valid_r <= 1'b0;
    end
  end

  // the read register is decoded from the port address so the read mux starts at a flop
  reg_e read_reg_r;
  logic read_bounds_r;
  logic read_state_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ar_addr_r <= '0;
      read_reg_r <= decode('0);
      read_bounds_r <= decode('0) == REG_REGION_BOUNDS;
      read_state_r <= decode('0) == REG_REGION_STATE;
    end else if (read_fire) begin
      ar_addr_r <= i_csr_araddr;
      read_reg_r <= decode(i_csr_araddr[CSR_ADDR_W-1:WORD_LSB]);
      read_bounds_r <= decode(i_csr_araddr[CSR_ADDR_W-1:WORD_LSB]) == REG_REGION_BOUNDS;
      read_state_r <= decode(i_csr_araddr[CSR_ADDR_W-1:WORD_LSB]) == REG_REGION_STATE;
    end
  end

  // read data
  reg_e read_reg;
  logic [DATA_W-1:0] read_data;
  logic [RESP_W-1:0] read_resp;
  logic [STAGE_INDEX_W-1:0] read_stage_index;
  logic read_pending;

  assign read_reg = read_reg_r;
  assign read_stage_index = ar_addr_r[WORD_LSB+:STAGE_INDEX_W];

  // a staging word being written in this cycle is forwarded, so a read sees every earlier write
  logic [DATA_W-1:0] stage_word;
  assign stage_word = (stage_write && stage_index == read_stage_index) ? write_data_r :
      spill_stage_r[read_stage_index];

  always_comb begin
    read_data = '0;
    read_resp = RESP_OKAY;
    read_pending = 1'b0;
    unique case (read_reg)
      REG_NONE: read_resp = RESP_DECERR;
      REG_ID: read_data = ID_VALUE;
      REG_CONFIG0: begin
        read_data[7:0]   = 8'(PROFILES);
        read_data[11:8]  = 4'(TREES);
        read_data[15:12] = 4'(LEAF_SIZE);
        read_data[23:16] = 8'(SPILL);
        read_data[31:24] = 8'(LATENCY);
      end
      REG_CONFIG1: begin
        read_data[16:0]  = 17'(RULES);
        read_data[24:17] = 8'(REGIONS);
      end
      REG_STATUS: begin
        read_data[0] = i_init_done;
        read_data[1] = i_update_idle;
      end
      REG_INT_STATUS: read_data[INT_BITS-1:0] = int_status_r;
      REG_INT_ENABLE: read_data[INT_BITS-1:0] = int_enable_r;
      REG_FAIL_ACTION: read_data[ACTION_DATA_W-1:0] = i_fail_action;
      REG_COMMIT_STATUS: begin
        read_data[$bits(commit_code_e)-1:0] = commit_code_r;
        read_data[UPPER_LSB+:HALF_W] = commit_refusals_r;
      end
      REG_DESC_DATA0: read_data = desc_low_r;
      REG_DESC_DATA1: read_data[DESC_HIGH_W-1:0] = desc_high_r;
      REG_REGION_SELECT: begin
        read_data[REGION_W-1:0] = region_index_r;
        read_data[TREE_LSB+:TREE_W] = region_pipeline_r;
        read_data[MEM_LSB+:MEM_W] = region_mem_r;
      end
      REG_REGION_BOUNDS: begin
        if (!region_selected_r) read_resp = RESP_SLVERR;
      end
      REG_REGION_STATE: begin
        if (region_selected_r) read_pending = 1'b1;
        else read_resp = RESP_SLVERR;
      end
      REG_SPILL_STAGE: read_data = stage_word;
      REG_SPILL_SELECT: read_data[SPILL_INDEX_W-1:0] = spill_select_r;
      REG_SPILL_STATE: begin
        if (32'(spill_select_r) < SPILL) read_data = i_spill_state;
        else read_resp = RESP_SLVERR;
      end
      REG_DEFAULT_ACTION: begin
        if (profile_in_range(ar_addr_r[WORD_LSB+:PROFILE_W])) begin
          read_data[ACTION_DATA_W-1:0] = i_default_staged;
        end else begin
          read_resp = RESP_SLVERR;
        end
      end
      REG_COUNTER: read_data = counter_value;
      REG_SCRUB_CONTROL: begin
        read_data[ENABLE_BIT] = scrub_enable_r;
        read_data[UPPER_LSB+:INTERVAL_W] = scrub_interval_r;
      end
      REG_SCRUB_PASSES: read_data = i_scrub_passes;
      REG_INJECT: begin
        read_data[MEM_ID_W-1:0] = inject_mem_id_r;
        read_data[TWO_BIT] = inject_two_r;
        read_data[VALID_BIT] = i_inject_armed;
      end
      REG_INJECT_POS: begin
        read_data[INJ_POS_W-1:0] = inject_pos0_r;
        read_data[UPPER_LSB+:INJ_POS_W] = inject_pos1_r;
      end
      REG_CORR_LAST: begin
        read_data[ROW_W-1:0] = i_corr_last_row;
        read_data[UPPER_LSB+:MEM_ID_W] = i_corr_last_mem_id;
        read_data[VALID_BIT] = i_corr_last_valid;
      end
      REG_UE_LOG: begin
        read_data[ROW_W-1:0] = i_ue_head_row;
        read_data[UPPER_LSB+:MEM_ID_W] = i_ue_head_mem_id;
        read_data[SCRUB_BIT] = i_ue_head_scrub;
        read_data[VALID_BIT] = i_ue_head_valid;
      end
      REG_UE_LOG_STATUS: begin
        read_data[LOG_COUNT_W-1:0]   = i_ue_count;
        read_data[UPPER_LSB+:HALF_W] = i_ue_lost;
      end
      REG_STATS_STATUS: begin
        read_data[BUSY_BIT] = i_snap_busy;
        read_data[HELD_BIT] = i_snap_valid;
      end
      REG_STATS_PACKETS: read_data = i_snap_packets;
      REG_STATS_BYTES_LO: read_data = i_snap_bytes[DATA_W-1:0];
      REG_STATS_BYTES_HI: read_data[BYTES_HIGH_W-1:0] = i_snap_bytes[DATA_W+:BYTES_HIGH_W];
      REG_STATS_FLAGS: read_data[FLAGS_W-1:0] = i_snap_flags;
      default: begin
        if (write_only(read_reg)) read_resp = RESP_SLVERR;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r <= 1'b0;
    end else if (ar_valid_r && read_advance) begin
      rvalid_r <= 1'b1;
    end else if (i_csr_rready) begin
      rvalid_r <= 1'b0;
    end
  end

  logic read_capture;
  assign read_capture = ar_valid_r && read_advance;

  // the log head is taken into the read data in the cycle it is popped
  assign o_ue_pop = read_capture && read_reg == REG_UE_LOG;

  // The region words come late through the update unit's table mux, so they
  // join the read data after the register mux under flop selects.
  logic [DATA_W-1:0] region_word;
  logic [$bits(region_state_e)-1:0] region_state_word;

  assign region_state_word = (i_region_state == REGION_RETIRING) ? REGION_DRAINING : i_region_state;
  assign region_word = (i_region_bounds & {DATA_W{read_bounds_r && region_selected_r}}) |
      DATA_W'(region_state_word & {$bits(
      region_state_e
  ) {read_state_r && region_selected_r}});

  always_ff @(posedge i_clk) begin
    if (read_capture) begin
      rdata_r <= read_data | region_word;
      rresp_r <= read_resp;
    end
  end

  // The pending row count comes late from the update unit's adder, so it is
  // sampled every cycle without an enable and joins the data after the
  // register. A second register holds it while the read waits for RREADY.
  logic pending_select_r;
  logic pending_fresh_r;
  logic [HALF_W-1:0] pending_sample_r;
  logic [HALF_W-1:0] pending_hold_r;
  logic [HALF_W-1:0] pending_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_select_r <= 1'b0;
      pending_fresh_r  <= 1'b0;
    end else begin
      if (read_capture) pending_select_r <= read_pending;
      pending_fresh_r <= read_capture;
    end
  end

  always_ff @(posedge i_clk) begin
    pending_sample_r <= i_region_pending;
    if (pending_fresh_r) pending_hold_r <= pending_sample_r;
  end

  assign pending_read = pending_fresh_r ? pending_sample_r : pending_hold_r;

  assign o_csr_rvalid = i_rst_n && rvalid_r;
  assign o_csr_rdata  = rdata_r | {pending_read & {HALF_W{pending_select_r}}, HALF_W'(0)};
  assign o_csr_rresp  = rresp_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // handshakes
  a_ready_low_in_reset :
  assert property (@(posedge i_clk) disable iff (1'b0)
      !i_rst_n |-> !o_csr_awready && !o_csr_wready && !o_csr_arready && !o_csr_bvalid &&
      !o_csr_rvalid);

  a_aw_w_together :
  assert property (o_csr_awready == o_csr_wready);

  a_b_held :
  assert property (o_csr_bvalid && !i_csr_bready |=> o_csr_bvalid && $stable(o_csr_bresp));

  a_r_held :
  assert property (o_csr_rvalid && !i_csr_rready |=> o_csr_rvalid && $stable(
      o_csr_rdata
  ) && $stable(
      o_csr_rresp
  ));

  a_one_b_outstanding :
  assert property ($onehot0({b_pending, commit_wait, bounds_wait, load_start, stats_wait}));

  a_decode_never_stalls :
  assert property (write_valid_r |-> !bvalid_r && !commit_wait_r && !bounds_wait_r &&
      !stats_wait_r);

  a_snap_waits :
  assert property (stats_wait |-> !o_csr_awready);

  a_snap_rule_held :
  assert property (stats_wait_r |-> $stable(o_snap_rule));

  a_commit_rsp_expected :
  assert property (i_commit_rsp.valid |-> commit_wait_r);

  a_bounds_done_expected :
  assert property (i_bounds_done |-> bounds_wait_r);

  // commits, with B at most 8 cycles after the handshake
  a_commit_b_in_time :
  assert property (commit_start |-> ##[1:7] commit_done);

  a_no_write_before_apply :
  assert property (commit_done |=> !(o_desc_write.valid || o_default_write.valid ||
      o_fail_write.valid || o_commit_req.valid || o_bounds_write.valid || o_spill_load.valid ||
      o_spill_disarm.valid || o_inject || o_snap));

  a_one_command :
  assert property ($onehot0(
      {
        o_desc_write.valid,
        o_default_write.valid,
        o_fail_write.valid,
        o_commit_req.valid,
        o_bounds_write.valid,
        o_spill_load.valid,
        o_spill_disarm.valid,
        o_inject,
        o_snap
      }
  ));

  a_irq_matches :
  assert property (o_irq == |(int_status_r & int_enable_r));

  // registered decodes
  a_region_selected_matches :
  assert property (region_selected_r == region_in_range(
      region_index_r, region_pipeline_r, region_mem_r
  ));

  a_read_reg_matches :
  assert property (read_reg_r == decode(ar_addr_r[CSR_ADDR_W-1:WORD_LSB]));

  a_region_reads_match :
  assert property (read_bounds_r == (read_reg_r == REG_REGION_BOUNDS) &&
      read_state_r == (read_reg_r == REG_REGION_STATE));
`endif

endmodule
