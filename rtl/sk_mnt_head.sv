module sk_mnt_head
  import sk_pkg::*;
#(
    parameter int TREES = 4,
    parameter int LEAF_SIZE = 8,
    parameter int LANES = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  img_row_t i_row,
    output logic     o_row_ready,

    input  scrub_cmd_t i_scrub_cmd,
    output logic       o_scrub_ready,

    input  inj_arm_t i_inj_arm,
    output logic     o_inj_taken,

    output mnt_cmd_t    o_mnt_cmd,
    input  mnt_joined_t i_mnt_status[MNT_MEMS],

    output logic [3:0] o_landed_count[BURSTS],
    output logic       o_busy
);

  localparam int COUNT_W = 4;
  localparam int DEPTH = mnt_image_depth(LANES);
  localparam int CREDIT_W = $clog2(DEPTH + 1);

  localparam logic [MNT_MEMS-1:0] PRESENT = mnt_present(TREES, LEAF_SIZE);

  // landed reports, registered on entry
  logic [MNT_MEMS-1:0] landed_r;
  logic [CREDIT_W-1:0] credit_r[MNT_MEMS];
  logic [CREDIT_W-1:0] credit_nxt[MNT_MEMS];
  logic [MNT_MEMS-1:0] held_r;
  logic [MNT_MEMS-1:0] credit;
  logic [MNT_MEMS-1:0] sent;
  logic [BURST_TAG_W-1:0] tag_r[MNT_MEMS][DEPTH];

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < MNT_MEMS; i++) begin
      if (!i_rst_n) begin
        landed_r[i] <= 1'b0;
      end else begin
        landed_r[i] <= PRESENT[i] && i_mnt_status[i].landed;
      end
    end
  end

  // a credit is usable in the cycle its report shows in landed_r; held_r keeps
  // the count's zero test off the row's credit lookup
  assign credit = held_r | landed_r;

  // image rows first, then the scrubber
  logic row_credit;
  logic send_image;
  logic send_scrub;
  logic inject;

  logic [(1<<MEM_ID_W)-1:0] credit_by_id;

  assign credit_by_id = (1 << MEM_ID_W)'(credit);
  assign row_credit = credit_by_id[i_row.mem_id];

  assign send_image = i_row.valid && row_credit;
  assign send_scrub = !send_image && i_scrub_cmd.valid;
  assign inject = send_image && i_inj_arm.armed && i_inj_arm.mem_id == i_row.mem_id;

  assign o_row_ready = row_credit;
  assign o_scrub_ready = !send_image;
  assign o_inj_taken = inject;

  always_comb begin
    for (int i = 0; i < MNT_MEMS; i++) begin
      sent[i] = send_image && i_row.mem_id == MEM_ID_W'(i);
    end
  end

  always_comb begin
    for (int i = 0; i < MNT_MEMS; i++) begin
      credit_nxt[i] = credit_r[i] + CREDIT_W'(landed_r[i]) - CREDIT_W'(sent[i]);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int i = 0; i < MNT_MEMS; i++) begin
      if (!i_rst_n) begin
        credit_r[i] <= PRESENT[i] ? CREDIT_W'(DEPTH) : '0;
        held_r[i]   <= PRESENT[i];
      end else if (PRESENT[i]) begin
        credit_r[i] <= credit_nxt[i];
        held_r[i]   <= credit_nxt[i] != '0;
      end else begin
        held_r[i] <= 1'b0;
      end
    end
  end

  // burst tags of the rows in flight to each memory, oldest first; a memory
  // reports its rows landed in the order they were sent
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < MNT_MEMS; i++) begin
      if (!i_rst_n) begin
        for (int position = 0; position < DEPTH; position++) tag_r[i][position] <= '0;
      end else begin
        logic [CREDIT_W-1:0] kept;
        kept = CREDIT_W'(DEPTH) - credit_r[i] - CREDIT_W'(landed_r[i]);
        for (int position = 0; position < DEPTH; position++) begin
          if (sent[i] && kept == CREDIT_W'(position)) begin
            tag_r[i][position] <= i_row.tag;
          end else if (landed_r[i] && position + 1 < DEPTH) begin
            tag_r[i][position] <= tag_r[i][(position+1)%DEPTH];
          end
        end
      end
    end
  end

  // command register; data is loaded only with an image row and is not reset
  logic cmd_valid_r;
  logic cmd_scrub_r;
  logic [MEM_ID_W-1:0] cmd_mem_id_r;
  logic [ROW_W-1:0] cmd_row_r;
  inj_t cmd_inj_r;
  logic [MAX_ROW_DATA_W-1:0] cmd_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_valid_r <= 1'b0;
      cmd_scrub_r <= 1'b0;
      cmd_mem_id_r <= '0;
      cmd_row_r <= '0;
      cmd_inj_r <= '0;
    end else begin
      cmd_valid_r <= send_image || send_scrub;
      cmd_inj_r   <= '0;
      if (send_image) begin
        cmd_scrub_r <= 1'b0;
        cmd_mem_id_r <= i_row.mem_id;
        cmd_row_r <= i_row.row;
        cmd_inj_r <= '{
            valid: inject,
            two: i_inj_arm.two,
            pos1: i_inj_arm.pos1,
            pos0: i_inj_arm.pos0,
            lane: i_inj_arm.lane
        };
      end else if (send_scrub) begin
        cmd_scrub_r <= 1'b1;
        cmd_mem_id_r <= i_scrub_cmd.mem_id;
        cmd_row_r <= i_scrub_cmd.row;
      end
    end
  end

  // The row data load whenever a finished row is offered, which keeps their
  // wide enable off the credit lookup. A scrub command carries no data, so
  // whatever the register holds then is never read.
  always_ff @(posedge i_clk) begin
    if (i_row.valid) begin
      cmd_data_r <= i_row.data;
    end
  end

  assign o_mnt_cmd = '{
          valid: cmd_valid_r,
          scrub: cmd_scrub_r,
          mem_id: cmd_mem_id_r,
          row: cmd_row_r,
          inj: cmd_inj_r,
          data: cmd_data_r
      };

  // landed rows per burst tag
  logic [COUNT_W-1:0] count_r[BURSTS];
  logic landing_r;

  always_ff @(posedge i_clk) begin
    for (int t = 0; t < BURSTS; t++) begin
      if (!i_rst_n) begin
        count_r[t] <= '0;
      end else begin
        logic [COUNT_W-1:0] sum;
        sum = '0;
        for (int i = 0; i < MNT_MEMS; i++) begin
          if (landed_r[i] && tag_r[i][0] == BURST_TAG_W'(t)) begin
            sum = sum + COUNT_W'(1);
          end
        end
        count_r[t] <= sum;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      landing_r <= 1'b0;
    end else begin
      landing_r <= landed_r != '0;
    end
  end

  assign o_landed_count = count_r;
  always_comb begin
    o_busy = landing_r;
    for (int i = 0; i < MNT_MEMS; i++) begin
      if (PRESENT[i] && credit_r[i] != CREDIT_W'(DEPTH)) o_busy = 1'b1;
    end
  end

  logic unused_status;
  always_comb begin
    unused_status = 1'b0;
    for (int i = 0; i < MNT_MEMS; i++) begin
      unused_status ^= ^{i_mnt_status[i].scrub_corrected, i_mnt_status[i].scrub_uncorrectable,
                         i_mnt_status[i].scrub_freed};
    end
  end

`ifndef SYNTHESIS
  // rows sent and not yet reported, per memory
  int outstanding[MNT_MEMS];
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < MNT_MEMS; i++) begin
      if (!i_rst_n) begin
        outstanding[i] <= 0;
      end else begin
        outstanding[i] <= outstanding[i] - int'(landed_r[i]) + int'(sent[i]);
      end
    end
  end

  logic credit_overrun;
  logic credit_doubled;
  logic credit_lost;
  logic held_wrong;
  logic landed_idle;
  logic absent_status;
  always_comb begin
    credit_overrun = 1'b0;
    credit_doubled = 1'b0;
    credit_lost = 1'b0;
    held_wrong = 1'b0;
    landed_idle = 1'b0;
    absent_status = 1'b0;
    for (int i = 0; i < MNT_MEMS; i++) begin
      if (outstanding[i] > DEPTH) credit_overrun = 1'b1;
      if (32'(credit_r[i]) + 32'(landed_r[i]) > DEPTH) credit_doubled = 1'b1;
      if (PRESENT[i] && 32'(credit_r[i]) + outstanding[i] != DEPTH) credit_lost = 1'b1;
      if (held_r[i] != (PRESENT[i] && credit_r[i] != '0)) held_wrong = 1'b1;
      if (landed_r[i] && outstanding[i] == 0) landed_idle = 1'b1;
      if (!PRESENT[i] && i_mnt_status[i] != '0) absent_status = 1'b1;
    end
  end

  a_credit_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !credit_overrun);

  a_credit_doubled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !credit_doubled);

  a_credit_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !credit_lost);

  a_credit_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !held_wrong);

  a_landed_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !landed_idle);

  a_absent_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !absent_status);

  a_one_command :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(send_image && send_scrub));

  a_inj_image_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mnt_cmd.inj.valid |-> o_mnt_cmd.valid && !o_mnt_cmd.scrub);

  a_inj_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_inj_taken |-> i_inj_arm.armed);

  a_command_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mnt_cmd.valid |-> mnt_mem_exists(
      int'(o_mnt_cmd.mem_id), TREES, LEAF_SIZE
  ));

  a_row_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_row.valid && !o_row_ready |=> i_row.valid && $stable(
      i_row
  ));

  a_scrub_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_scrub_cmd.valid && !o_scrub_ready |=> i_scrub_cmd.valid && $stable(
      i_scrub_cmd
  ));
`endif

endmodule
