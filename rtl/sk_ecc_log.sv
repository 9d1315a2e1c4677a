module sk_ecc_log
  import sk_pkg::*;
#(
    parameter  int TREES     = 4,
    parameter  int LEAF_SIZE = 8,
    parameter  int LANES     = 1,
    localparam int MEMS      = MNT_MEMS,
    localparam int BANKS     = meter_banks(LANES),
    localparam int LOST_W    = $clog2(ecc_reports(LANES) + 1)
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    // the memory ID of a report is its index here
    // verilator lint_off UNUSEDSIGNAL
    input  ecc_report_t                  i_key_report      [LANES][MEMS],
    input  ecc_report_t                  i_scrub_report    [ MEMS],
    // verilator lint_on UNUSEDSIGNAL
    input  logic          [  LANE_W-1:0] i_scrub_lane      [ MEMS],
    input  meter_report_t                i_meter_report    [BANKS],
    output logic                         o_repair_valid,
    output logic          [MEM_ID_W-1:0] o_repair_mem_id,
    output logic          [   ROW_W-1:0] o_repair_row,
    output logic                         o_corrected,
    output logic                         o_corr_last_valid,
    output logic          [MEM_ID_W-1:0] o_corr_last_mem_id,
    output logic          [   ROW_W-1:0] o_corr_last_row,
    output logic          [  LANE_W-1:0] o_corr_last_lane,
    input  logic                         i_ue_pop,
    output logic                         o_ue_head_valid,
    output logic                         o_ue_head_scrub,
    output logic          [MEM_ID_W-1:0] o_ue_head_mem_id,
    output logic          [   ROW_W-1:0] o_ue_head_row,
    output logic          [  LANE_W-1:0] o_ue_head_lane,
    output logic          [         3:0] o_ue_count,
    output logic          [        15:0] o_ue_lost,
    output logic                         o_uncorrectable,
    output logic                         o_log_overflow,
    output logic                         o_lost_report,
    output logic          [  LOST_W-1:0] o_lost_count
);

  localparam int LOG_DEPTH = 8;
  localparam int ENTRY_W = 1 + LANE_W + MEM_ID_W + ROW_W;
  localparam int CLASH_W = $clog2(LANES + 1);
  localparam int LOG_COUNT_W = $clog2(LOG_DEPTH + 1);
  localparam int IDS = ECC_IDS;

  // stage 1: one report per memory, uncorrectable first, then key reads by
  // lane, then the scrub report. A meter bank sends at most one report a cycle.
  logic [IDS-1:0] report_valid_r;
  logic [IDS-1:0] report_uncorrectable_r;
  logic [IDS-1:0] report_scrub_r;
  logic [CLASH_W-1:0] report_clash_r[IDS];
  logic [LANE_W-1:0] report_lane_r[IDS];
  logic [ROW_W-1:0] report_row_r[IDS];

  for (genvar index = 0; index < IDS; index++) begin : g_merge
    if (index < MEMS && mnt_mem_exists(index, TREES, LEAF_SIZE)) begin : g_on
      localparam int SOURCES = LANES + 1;

      logic [SOURCES-1:0] source_valid;
      logic [SOURCES-1:0] source_uncorrectable;
      logic [SOURCES-1:0] source_pick;
      logic [ROW_W-1:0] source_row[SOURCES];
      logic [LANE_W-1:0] source_lane[SOURCES];
      logic [ROW_W-1:0] pick_row;
      logic [LANE_W-1:0] pick_lane;
      logic [CLASH_W-1:0] clash;

      always_comb begin
        for (int lane = 0; lane < LANES; lane++) begin
          source_valid[lane] = i_key_report[lane][index].valid;
          source_uncorrectable[lane] = i_key_report[lane][index].uncorrectable;
          source_row[lane] = i_key_report[lane][index].row;
          source_lane[lane] = LANE_W'(lane);
        end
        source_valid[LANES] = i_scrub_report[index].valid;
        source_uncorrectable[LANES] = i_scrub_report[index].uncorrectable;
        source_row[LANES] = i_scrub_report[index].row;
        source_lane[LANES] = i_scrub_lane[index];
      end

      always_comb begin
        logic [SOURCES-1:0] candidates;
        candidates = ((source_valid & source_uncorrectable) != '0) ?
            source_valid & source_uncorrectable : source_valid;
        source_pick = '0;
        for (int source = SOURCES - 1; source >= 0; source--) begin
          if (candidates[source]) source_pick = SOURCES'(1) << source;
        end
        pick_row = '0;
        pick_lane = '0;
        clash = '0;
        for (int source = 0; source < SOURCES; source++) begin
          pick_row |= source_row[source] & {ROW_W{source_pick[source]}};
          pick_lane |= source_lane[source] & {LANE_W{source_pick[source]}};
          clash += CLASH_W'(source_valid[source] && !source_pick[source]);
        end
      end

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          report_valid_r[index] <= 1'b0;
          report_uncorrectable_r[index] <= 1'b0;
          report_scrub_r[index] <= 1'b0;
          report_clash_r[index] <= '0;
        end else begin
          report_valid_r[index] <= source_valid != '0;
          report_uncorrectable_r[index] <= (source_pick & source_uncorrectable) != '0;
          report_scrub_r[index] <= source_pick[LANES];
          report_clash_r[index] <= clash;
        end
      end

      always_ff @(posedge i_clk) begin
        report_row_r[index]  <= pick_row;
        report_lane_r[index] <= pick_lane;
      end
    end else if (meter_bank_exists(index, LANES)) begin : g_meter
      localparam int BANK = index - int'(MEM_ID_METER);

      // bank 2 w + r is read by lane r
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          report_valid_r[index] <= 1'b0;
          report_uncorrectable_r[index] <= 1'b0;
          report_scrub_r[index] <= 1'b0;
        end else begin
          report_valid_r[index] <= i_meter_report[BANK].valid;
          report_uncorrectable_r[index] <= i_meter_report[BANK].uncorrectable;
          report_scrub_r[index] <= i_meter_report[BANK].sweep;
        end
      end

      always_ff @(posedge i_clk) begin
        report_row_r[index] <= ROW_W'(i_meter_report[BANK].row);
      end

      assign report_clash_r[index] = '0;
      assign report_lane_r[index]  = LANE_W'(BANK % MAX_LANES);
    end else begin : g_off
      assign report_valid_r[index] = 1'b0;
      assign report_uncorrectable_r[index] = 1'b0;
      assign report_scrub_r[index] = 1'b0;
      assign report_clash_r[index] = '0;
      assign report_lane_r[index] = '0;
      assign report_row_r[index] = '0;
    end
  end

  // stage 2: lowest memory ID among the uncorrectable reports, else among the corrected
  logic [IDS-1:0] uncorrectable_valid;
  logic [IDS-1:0] candidates;
  logic [IDS-1:0] pick;
  logic pick_scrub;
  logic pick_meter;
  logic [LANE_W-1:0] pick_lane;
  logic [ROW_W-1:0] pick_row;
  logic [MEM_ID_W-1:0] pick_mem_id;
  logic [LOST_W-1:0] reports;

  assign uncorrectable_valid = report_valid_r & report_uncorrectable_r;
  assign candidates = (|uncorrectable_valid) ? uncorrectable_valid : report_valid_r;
  assign pick = IDS'(lowest_one(PICK_W'(candidates)));

  always_comb begin
    pick_scrub = 1'b0;
    pick_meter = 1'b0;
    pick_lane = '0;
    pick_row = '0;
    pick_mem_id = '0;
    reports = '0;
    for (int index = 0; index < IDS; index++) begin
      pick_scrub |= pick[index] && report_scrub_r[index];
      pick_meter |= pick[index] && index >= MEMS;
      pick_lane |= report_lane_r[index] & {LANE_W{pick[index]}};
      pick_row |= report_row_r[index] & {ROW_W{pick[index]}};
      pick_mem_id |= MEM_ID_W'(index) & {MEM_ID_W{pick[index]}};
      reports += LOST_W'(report_valid_r[index]) + LOST_W'(report_clash_r[index]);
    end
  end

  logic winner_valid_r;
  logic winner_uncorrectable_r;
  logic winner_scrub_r;
  logic winner_meter_r;
  logic [LANE_W-1:0] winner_lane_r;
  logic [MEM_ID_W-1:0] winner_mem_id_r;
  logic [ROW_W-1:0] winner_row_r;
  logic [LOST_W-1:0] lost_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      winner_valid_r <= 1'b0;
      winner_uncorrectable_r <= 1'b0;
      lost_r <= '0;
    end else begin
      winner_valid_r <= |report_valid_r;
      winner_uncorrectable_r <= |uncorrectable_valid;
      lost_r <= reports - LOST_W'(|report_valid_r);
    end
  end

  always_ff @(posedge i_clk) begin
    winner_scrub_r  <= pick_scrub;
    winner_meter_r  <= pick_meter;
    winner_lane_r   <= pick_lane;
    winner_mem_id_r <= pick_mem_id;
    winner_row_r    <= pick_row;
  end

  // stage 3: corrected errors
  logic corr_last_valid_r;
  logic [LANE_W-1:0] corr_last_lane_r;
  logic [MEM_ID_W-1:0] corr_last_mem_id_r;
  logic [ROW_W-1:0] corr_last_row_r;
  logic corrected_r;
  logic repair_valid_r;
  logic [MEM_ID_W-1:0] repair_mem_id_r;
  logic [ROW_W-1:0] repair_row_r;
  logic winner_corrected;
  logic repeat_last;

  assign winner_corrected = winner_valid_r && !winner_uncorrectable_r;
  assign repeat_last = corr_last_valid_r && corr_last_lane_r == winner_lane_r &&
      corr_last_mem_id_r == winner_mem_id_r && corr_last_row_r == winner_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      corr_last_valid_r <= 1'b0;
      corr_last_lane_r <= '0;
      corr_last_mem_id_r <= '0;
      corr_last_row_r <= '0;
      corrected_r <= 1'b0;
      repair_valid_r <= 1'b0;
    end else begin
      corrected_r <= winner_corrected && !repeat_last;
      // A scrub read writes its own correction back, so only key reads queue a
      // repair. The meter writes back every row that a key reads.
      repair_valid_r <= winner_corrected && !winner_scrub_r && !winner_meter_r;
      if (winner_corrected && !repeat_last) begin
        corr_last_valid_r <= 1'b1;
        corr_last_lane_r <= winner_lane_r;
        corr_last_mem_id_r <= winner_mem_id_r;
        corr_last_row_r <= winner_row_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (winner_corrected) begin
      repair_mem_id_r <= winner_mem_id_r;
      repair_row_r <= winner_row_r;
    end
  end

  assign o_repair_valid = repair_valid_r;
  assign o_repair_mem_id = repair_mem_id_r;
  assign o_repair_row = repair_row_r;
  assign o_corrected = corrected_r;
  assign o_corr_last_valid = corr_last_valid_r;
  assign o_corr_last_lane = corr_last_lane_r;
  assign o_corr_last_mem_id = corr_last_mem_id_r;
  assign o_corr_last_row = corr_last_row_r;

  // stage 3: uncorrectable errors into the log
  logic log_full;
  logic log_empty;
  logic log_push;
  logic log_overflow;
  logic [ENTRY_W-1:0] log_head;
  logic [LOG_COUNT_W-1:0] log_count;
  logic uncorrectable_r;
  logic overflow_r;
  logic lost_report_r;
  logic [15:0] ue_lost_r;

  assign log_push = winner_valid_r && winner_uncorrectable_r && !log_full;
  assign log_overflow = winner_valid_r && winner_uncorrectable_r && log_full;

  sk_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(LOG_DEPTH)
  ) u_log (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (log_push),
      .i_data ({winner_scrub_r, winner_lane_r, winner_mem_id_r, winner_row_r}),
      .o_full (log_full),
      .i_pop  (i_ue_pop && !log_empty),
      .o_data (log_head),
      .o_empty(log_empty),
      .o_count(log_count)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      uncorrectable_r <= 1'b0;
      overflow_r <= 1'b0;
      lost_report_r <= 1'b0;
      ue_lost_r <= '0;
    end else begin
      uncorrectable_r <= winner_valid_r && winner_uncorrectable_r;
      overflow_r <= log_overflow;
      lost_report_r <= (lost_r != '0);
      if (log_overflow && ue_lost_r != '1) ue_lost_r <= ue_lost_r + 1'b1;
    end
  end

  assign o_ue_head_valid = !log_empty;
  assign {o_ue_head_scrub, o_ue_head_lane, o_ue_head_mem_id, o_ue_head_row} =
      log_empty ? '0 : log_head;
  assign o_ue_count = 4'(log_count);
  assign o_ue_lost = ue_lost_r;
  assign o_uncorrectable = uncorrectable_r;
  assign o_log_overflow = overflow_r;
  assign o_lost_report = lost_report_r;

  logic [LOST_W-1:0] lost_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) lost_count_r <= '0;
    else lost_count_r <= lost_r;
  end

  assign o_lost_count = lost_count_r;

  if (IDS > PICK_W) begin : g_ids_check
    $error("%0d report IDs do not fit the %0d-bit pick", IDS, PICK_W);
  end

`ifndef SYNTHESIS
  default clocking @(posedge i_clk);
  endclocking

  for (genvar index = 0; index < MEMS; index++) begin : g_check
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      a_key_id :
      assert property (disable iff (!i_rst_n)
          i_key_report[lane][index].valid |-> i_key_report[lane][index].mem_id == MEM_ID_W'(index));

      if (!mnt_mem_exists(index, TREES, LEAF_SIZE)) begin : g_absent
        a_absent_key_quiet :
        assert property (disable iff (!i_rst_n) !i_key_report[lane][index].valid);
      end
    end

    a_scrub_lane :
    assert property (disable iff (!i_rst_n) i_scrub_report[index].valid |-> 32'(i_scrub_lane[index]) < LANES);

    a_scrub_id :
    assert property (disable iff (!i_rst_n)
        i_scrub_report[index].valid |-> i_scrub_report[index].mem_id == MEM_ID_W'(index));

    if (!mnt_mem_exists(index, TREES, LEAF_SIZE)) begin : g_absent
      a_absent_quiet :
      assert property (disable iff (!i_rst_n) !i_scrub_report[index].valid);
    end
  end

  a_repair_not_meter :
  assert property (disable iff (!i_rst_n) o_repair_valid |-> 32'(o_repair_mem_id) < MEMS);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_meter_check
    a_meter_bank :
    assert property (disable iff (!i_rst_n)
        i_meter_report[bank].valid |-> i_meter_report[bank].bank == METER_BANK_W'(bank));
  end

  a_pick_onehot :
  assert property (disable iff (!i_rst_n) $onehot0(pick) && ((|pick) == (|report_valid_r)));

  a_uncorrectable_first :
  assert property (disable iff (!i_rst_n)
      (|uncorrectable_valid) |-> (|(pick & uncorrectable_valid)));

  a_repair_from_key_read :
  assert property (disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_repair_valid |-> $past(
      winner_corrected && !winner_scrub_r && !winner_meter_r
  ));

  int clashes;
  always_comb begin
    clashes = 0;
    for (int index = 0; index < IDS; index++) clashes += int'(report_clash_r[index]);
  end

  a_every_report_accounted :
  assert property (disable iff (!i_rst_n) i_rst_n && (|report_valid_r) |=> 32'(lost_r) + 1 == $past(
      32'($countones(report_valid_r)) + 32'(clashes)
  ));
`endif

endmodule
