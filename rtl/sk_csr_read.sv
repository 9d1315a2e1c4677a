module sk_csr_read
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
    parameter int LANES = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [CSR_ADDR_W-1:0] i_csr_araddr,
    input  logic                  i_csr_arvalid,
    output logic                  o_csr_arready,
    output logic [          31:0] o_csr_rdata,
    output logic [           1:0] o_csr_rresp,
    output logic                  o_csr_rvalid,
    input  logic                  i_csr_rready,

    output logic [          PROFILE_W-1:0] o_default_select,
    output logic [  CSR_STAGE_INDEX_W-1:0] o_stage_select,
    output logic [CSR_COUNTER_INDEX_W-1:0] o_counter_select,
    output reg_e                           o_meter_reg,
    output logic [       RATE_CLASS_W-1:0] o_meter_profile,
    output logic                           o_ue_pop,

    input logic i_init_done,
    input logic i_update_idle,
    input logic [INT_BITS-1:0] i_int_status,
    input logic [INT_BITS-1:0] i_int_enable,
    input action_t i_fail_action,
    input logic [NEXT_HOP_W-1:0] i_fail_next_hop,
    input commit_code_e i_commit_code,
    input logic [15:0] i_commit_refusals,
    input logic [31:0] i_desc_low,
    input logic [DESC_W-33:0] i_desc_high,
    input logic [REGION_W-1:0] i_region_index,
    input logic [TREE_W-1:0] i_region_pipeline,
    input logic [$bits(mem_e)-1:0] i_region_mem,
    input logic i_region_selected,
    input bounds_t i_region_bounds,
    input region_state_e i_region_state,
    input logic [15:0] i_region_pending,
    input logic [31:0] i_stage_word,
    input logic [SPILL_INDEX_W-1:0] i_spill_select,
    input logic [31:0] i_spill_state,
    input action_t i_default_staged,
    input route_select_t i_route_select_staged,
    input logic [NEXT_HOP_W-1:0] i_next_hop_staged,
    input logic [31:0] i_counter_value,
    input logic i_scrub_enable,
    input logic [15:0] i_scrub_interval,
    input logic [31:0] i_scrub_passes,
    input logic [MEM_ID_W-1:0] i_inject_mem_id,
    input logic i_inject_two,
    input logic [LANE_W-1:0] i_inject_lane,
    input logic i_inject_armed,
    input logic [INJ_POS_W-1:0] i_inject_pos0,
    input logic [INJ_POS_W-1:0] i_inject_pos1,
    input logic i_corr_last_valid,
    input logic [MEM_ID_W-1:0] i_corr_last_mem_id,
    input logic [ROW_W-1:0] i_corr_last_row,
    input logic [LANE_W-1:0] i_corr_last_lane,
    input logic i_ue_head_valid,
    input logic i_ue_head_scrub,
    input logic [MEM_ID_W-1:0] i_ue_head_mem_id,
    input logic [ROW_W-1:0] i_ue_head_row,
    input logic [LANE_W-1:0] i_ue_head_lane,
    input logic [3:0] i_ue_count,
    input logic [15:0] i_ue_lost,
    input logic i_snap_busy,
    input logic i_snap_valid,
    input logic [31:0] i_snap_packets,
    input logic [39:0] i_snap_bytes,
    input logic [1:0] i_snap_flags,
    input logic [31:0] i_meter_data
);

  localparam int DATA_W = 32;
  localparam int DESC_HIGH_W = DESC_W - DATA_W;
  localparam int HALF_W = 16;
  localparam int RESP_W = 2;
  localparam int MEM_W = $bits(mem_e);
  localparam int INTERVAL_W = 16;
  localparam int BYTES_HIGH_W = 8;
  localparam int FLAGS_W = 2;
  localparam int LOG_COUNT_W = 4;
  localparam int STATE_W = $bits(region_state_e);
  localparam int READS = 2;

  // field positions in the status words
  localparam int TREE_LSB = 8;
  localparam int MEM_LSB = 12;
  localparam int UPPER_LSB = 16;
  localparam int TWO_BIT = 16;
  localparam int INJECT_LANE_BIT = 20;
  localparam int ERR_LANE_BIT = 24;
  localparam int SCRUB_BIT = 30;
  localparam int VALID_BIT = 31;
  localparam int ENABLE_BIT = 0;
  localparam int BUSY_BIT = 0;
  localparam int HELD_BIT = 1;

  function automatic logic profile_in_range(logic [PROFILE_W-1:0] profile);
    return 32'(profile) < PROFILES;
  endfunction

  // Every read is sampled in the cycle after its address handshake, then
  // passes two registers to RVALID. At most two reads are open, so the sample
  // stage always finds the next register free and never waits on RREADY.
  logic [1:0] open_r;
  logic read_fire;
  logic r_fire;

  assign o_csr_arready = i_rst_n && open_r < 2'(READS);
  assign read_fire = o_csr_arready && i_csr_arvalid;
  assign r_fire = o_csr_rvalid && i_csr_rready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) open_r <= '0;
    else open_r <= open_r + 2'(read_fire) - 2'(r_fire);
  end

  // byte offsets are dropped
  logic unused_offset;
  assign unused_offset = ^i_csr_araddr[CSR_WORD_LSB-1:0];

  // sample stage, with the register decoded from the port address
  logic sample_valid_r;
  logic [CSR_WORD_W-1:0] sample_word_r;
  reg_e sample_reg_r;
  logic sample_bounds_r;
  logic sample_state_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) sample_valid_r <= 1'b0;
    else sample_valid_r <= read_fire;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_word_r <= '0;
      sample_reg_r <= decode('0);
      sample_bounds_r <= decode('0) == REG_REGION_BOUNDS;
      sample_state_r <= decode('0) == REG_REGION_STATE;
    end else if (read_fire) begin
      sample_word_r <= i_csr_araddr[CSR_ADDR_W-1:CSR_WORD_LSB];
      sample_reg_r <= decode(i_csr_araddr[CSR_ADDR_W-1:CSR_WORD_LSB]);
      sample_bounds_r <= decode(i_csr_araddr[CSR_ADDR_W-1:CSR_WORD_LSB]) == REG_REGION_BOUNDS;
      sample_state_r <= decode(i_csr_araddr[CSR_ADDR_W-1:CSR_WORD_LSB]) == REG_REGION_STATE;
    end
  end

  assign o_default_select = sample_word_r[0+:PROFILE_W];
  assign o_stage_select = sample_word_r[0+:CSR_STAGE_INDEX_W];
  assign o_counter_select = sample_word_r[0+:CSR_COUNTER_INDEX_W];
  assign o_meter_reg = sample_reg_r;
  assign o_meter_profile = sample_word_r[CSR_METER_FIELD_W+:RATE_CLASS_W];

  // the log head is taken into the read data in the cycle it is popped
  assign o_ue_pop = sample_valid_r && sample_reg_r == REG_UE_LOG;

  // register mux
  logic [DATA_W-1:0] read_data;
  logic [RESP_W-1:0] read_resp;

  always_comb begin
    read_data = '0;
    read_resp = RESP_OKAY;
    unique case (sample_reg_r)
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
        read_data[29:25] = 5'(ROUTE_TABLES);
        read_data[31:30] = 2'(LANES - 1);
      end
      REG_STATUS: begin
        read_data[0] = i_init_done;
        read_data[1] = i_update_idle;
      end
      REG_INT_STATUS: read_data[INT_BITS-1:0] = i_int_status;
      REG_INT_ENABLE: read_data[INT_BITS-1:0] = i_int_enable;
      REG_FAIL_ACTION: read_data[ACTION_DATA_W-1:0] = i_fail_action;
      REG_FAIL_NEXT_HOP: read_data[NEXT_HOP_W-1:0] = i_fail_next_hop;
      REG_COMMIT_STATUS: begin
        read_data[$bits(commit_code_e)-1:0] = i_commit_code;
        read_data[UPPER_LSB+:HALF_W] = i_commit_refusals;
      end
      REG_DESC_DATA0: read_data = i_desc_low;
      REG_DESC_DATA1: read_data[DESC_HIGH_W-1:0] = i_desc_high;
      REG_REGION_SELECT: begin
        read_data[REGION_W-1:0] = i_region_index;
        read_data[TREE_LSB+:TREE_W] = i_region_pipeline;
        read_data[MEM_LSB+:MEM_W] = i_region_mem;
      end
      REG_REGION_BOUNDS: begin
        if (!i_region_selected) read_resp = RESP_SLVERR;
      end
      REG_REGION_STATE: begin
        if (!i_region_selected) read_resp = RESP_SLVERR;
      end
      REG_SPILL_STAGE: read_data = i_stage_word;
      REG_SPILL_SELECT: read_data[SPILL_INDEX_W-1:0] = i_spill_select;
      REG_SPILL_STATE: begin
        if (32'(i_spill_select) < SPILL) read_data = i_spill_state;
        else read_resp = RESP_SLVERR;
      end
      REG_DEFAULT_ACTION: begin
        if (profile_in_range(sample_word_r[0+:PROFILE_W])) begin
          read_data[ACTION_DATA_W-1:0] = i_default_staged;
        end else begin
          read_resp = RESP_SLVERR;
        end
      end
      REG_ROUTE_SELECT: begin
        if (profile_in_range(sample_word_r[0+:PROFILE_W])) begin
          read_data = select_to_word(i_route_select_staged);
        end else begin
          read_resp = RESP_SLVERR;
        end
      end
      REG_DEFAULT_NEXT_HOP: begin
        if (profile_in_range(sample_word_r[0+:PROFILE_W])) begin
          read_data[NEXT_HOP_W-1:0] = i_next_hop_staged;
        end else begin
          read_resp = RESP_SLVERR;
        end
      end
      REG_COUNTER: read_data = i_counter_value;
      REG_SCRUB_CONTROL: begin
        read_data[ENABLE_BIT] = i_scrub_enable;
        read_data[UPPER_LSB+:INTERVAL_W] = i_scrub_interval;
      end
      REG_SCRUB_PASSES: read_data = i_scrub_passes;
      REG_INJECT: begin
        read_data[MEM_ID_W-1:0] = i_inject_mem_id;
        read_data[TWO_BIT] = i_inject_two;
        read_data[INJECT_LANE_BIT+:LANE_W] = i_inject_lane;
        read_data[VALID_BIT] = i_inject_armed;
      end
      REG_INJECT_POS: begin
        read_data[INJ_POS_W-1:0] = i_inject_pos0;
        read_data[UPPER_LSB+:INJ_POS_W] = i_inject_pos1;
      end
      REG_CORR_LAST: begin
        read_data[ROW_W-1:0] = i_corr_last_row;
        read_data[UPPER_LSB+:MEM_ID_W] = i_corr_last_mem_id;
        if (LANES > 1) read_data[ERR_LANE_BIT+:LANE_W] = i_corr_last_lane;
        read_data[VALID_BIT] = i_corr_last_valid;
      end
      REG_UE_LOG: begin
        read_data[ROW_W-1:0] = i_ue_head_row;
        read_data[UPPER_LSB+:MEM_ID_W] = i_ue_head_mem_id;
        if (LANES > 1) read_data[ERR_LANE_BIT+:LANE_W] = i_ue_head_lane;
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
      REG_METER_CLASS, REG_METER_PEAK_FINISH, REG_METER_COMMIT_FINISH, REG_METER_CONTROL,
      REG_METER_SWEEP, REG_METER_PEAK_RATE, REG_METER_COMMIT_RATE, REG_METER_PEAK_BURST,
      REG_METER_COMMIT_BURST, REG_METER_PROFILE_CONTROL, REG_METER_PEAK_CLOCK,
      REG_METER_COMMIT_CLOCK:
      read_data = i_meter_data;
      default: begin
        if (write_only(sample_reg_r)) read_resp = RESP_SLVERR;
      end
    endcase
  end

  // The region words and the pending count come late through the update
  // unit's table mux and adder, so they are registered on their own and join
  // the data one register later.
  logic mux_valid_r;
  logic [DATA_W-1:0] mux_data_r;
  logic [RESP_W-1:0] mux_resp_r;
  logic [DATA_W-1:0] mux_bounds_r;
  logic [STATE_W-1:0] mux_state_r;
  logic [HALF_W-1:0] mux_pending_r;
  logic mux_advance;
  logic [STATE_W-1:0] region_state_word;

  assign mux_advance = mux_valid_r && (!o_csr_rvalid || i_csr_rready);
  assign region_state_word = (i_region_state == REGION_RETIRING) ? REGION_DRAINING : i_region_state;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mux_valid_r <= 1'b0;
    end else if (sample_valid_r) begin
      mux_valid_r <= 1'b1;
    end else if (mux_advance) begin
      mux_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sample_valid_r) begin
      mux_data_r <= read_data;
      mux_resp_r <= read_resp;
      mux_bounds_r <= i_region_bounds & {DATA_W{sample_bounds_r && i_region_selected}};
      mux_state_r <= region_state_word & {STATE_W{sample_state_r && i_region_selected}};
      mux_pending_r <= i_region_pending & {HALF_W{sample_state_r && i_region_selected}};
    end
  end

  // response register
  logic rvalid_r;
  logic [DATA_W-1:0] rdata_r;
  logic [RESP_W-1:0] rresp_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rvalid_r <= 1'b0;
    end else if (mux_advance) begin
      rvalid_r <= 1'b1;
    end else if (i_csr_rready) begin
      rvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (mux_advance) begin
      rdata_r <= mux_data_r | mux_bounds_r | DATA_W'(mux_state_r) | {mux_pending_r, HALF_W'(0)};
      rresp_r <= mux_resp_r;
    end
  end

  assign o_csr_rvalid = i_rst_n && rvalid_r;
  assign o_csr_rdata  = rdata_r;
  assign o_csr_rresp  = rresp_r;

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n); a_r_held :
  assert property (i_rst_n && o_csr_rvalid && !i_csr_rready |=> o_csr_rvalid && $stable(
      o_csr_rdata
  ) && $stable(
      o_csr_rresp
  ));

  a_sample_never_waits :
  assert property (sample_valid_r |-> !mux_valid_r || mux_advance);

  a_open_reads :
  assert property (32'(open_r) == 32'(sample_valid_r) + 32'(mux_valid_r) + 32'(rvalid_r));

  a_read_reg_matches :
  assert property (sample_reg_r == decode(sample_word_r));

  a_region_reads_match :
  assert property (sample_bounds_r == (sample_reg_r == REG_REGION_BOUNDS) &&
      sample_state_r == (sample_reg_r == REG_REGION_STATE));
`endif

endmodule
