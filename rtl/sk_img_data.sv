module sk_img_data
  import sk_pkg::*;
#(
    parameter int LEAF_SIZE = 8,
    parameter int FIRST_W   = ROW_W + 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [  IMG_DATA_W-1:0] i_img_wdata,
    input  logic [IMG_DATA_W/8-1:0] i_img_wstrb,
    input  logic                    i_img_wlast,
    input  logic                    i_img_wvalid,
    output logic                    o_img_wready,

    output logic [BURST_TAG_W-1:0] o_load_tag,
    input  logic                   i_load_ready,
    input  logic                   i_load_refused,
    input  mem_e                   i_load_mem,
    input  logic [     TREE_W-1:0] i_load_pipeline,
    input  logic [    FIRST_W-1:0] i_load_first,
    input  logic [            7:0] i_load_len,

    output logic [BURST_TAG_W-1:0] o_tag,
    output logic                   o_burst_done,
    output logic                   o_row_discard,

    output img_row_t o_row,
    input  logic     i_row_ready
);

  localparam int LEAF_LOG = $clog2(LEAF_SIZE);
  localparam int ACTION_STRIDE = IMG_DATA_W / ACTION_WORDS;
  localparam int HELD_BEATS = MAX_ROW_BEATS - 1;

  // write data, one burst at a time in address order
  logic w_loaded_r;
  logic w_refused_r;
  logic w_action_r;
  logic w_four_r;
  mem_e w_mem_r;
  logic [TREE_W-1:0] w_pipeline_r;
  logic [7:0] w_len_r;
  logic [FIRST_W-1:0] w_position_r;
  logic [MEM_ID_W-1:0] w_mem_id_r;
  logic [ROW_W-1:0] w_target_row_r;
  logic [1:0] w_beat_r;
  logic [7:0] w_count_r;
  logic w_row_bad_r;
  logic [BURST_TAG_W-1:0] write_ptr_r;
  logic [IMG_DATA_W-1:0] beat_r[HELD_BEATS];

  img_row_t row_r;

  logic row_end;
  logic burst_end;
  logic row_blocked;
  logic w_ready;
  logic w_handshake;
  logic row_bad;
  logic row_discard;
  logic row_finish;
  logic load;
  logic [FIRST_W-1:0] next_position;
  mem_e next_mem;
  logic [TREE_W-1:0] next_pipeline;
  logic next_refused;
  logic [MEM_ID_W-1:0] next_mem_id;
  logic [ROW_W-1:0] next_row;

  // Only a beat that ends a row needs room in the finished-row register. The
  // head's take of that row is left out, because its credit lookup would
  // otherwise reach WREADY, so such a beat waits one cycle.
  assign row_end = !w_four_r || w_beat_r == 2'd3;
  assign burst_end = w_count_r == w_len_r;
  assign row_blocked = !w_refused_r && row_end && row_r.valid;
  assign w_ready = w_loaded_r && !row_blocked;
  assign w_handshake = w_ready && i_img_wvalid;
  assign row_bad = w_row_bad_r || !(&i_img_wstrb);
  assign row_discard = w_handshake && !w_refused_r && row_end && row_bad;
  assign row_finish = w_handshake && !w_refused_r && row_end && !row_bad;

  assign o_img_wready = i_rst_n && w_ready;

  // next burst once the current one ends, or the oldest one when none is loaded
  assign o_load_tag = w_loaded_r ? write_ptr_r + BURST_TAG_W'(1) : write_ptr_r;
  assign load = (!w_loaded_r || w_handshake && burst_end) && i_load_ready;

  // target of the next row, from the burst start or one past the current row
  always_comb begin
    if (load) begin
      next_position = i_load_first;
      next_mem = i_load_mem;
      next_pipeline = i_load_pipeline;
      next_refused = i_load_refused;
    end else begin
      next_position = w_position_r + FIRST_W'(1);
      next_mem = w_mem_r;
      next_pipeline = w_pipeline_r;
      next_refused = w_refused_r;
    end
    if (next_mem == MEM_ACTION) begin
      next_row = next_position[ROW_W-1:0];
      next_mem_id = MEM_ID_ACTION;
    end else if (next_mem == MEM_LEAF) begin
      next_row = ROW_W'(next_position >> LEAF_LOG);
      next_mem_id = {1'b0, next_pipeline, 1'b1, 3'(next_position[LEAF_LOG-1:0])};
    end else begin
      next_row = next_position[ROW_W-1:0];
      next_mem_id = {1'b0, next_pipeline, 1'b0, next_mem[2:0]};
    end
    if (next_refused) begin
      next_mem_id = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_loaded_r <= 1'b0;
      w_refused_r <= 1'b0;
      w_action_r <= 1'b0;
      w_four_r <= 1'b0;
      w_mem_r <= MEM_CUT0;
      w_pipeline_r <= '0;
      w_len_r <= '0;
      w_position_r <= '0;
      w_mem_id_r <= '0;
      w_target_row_r <= '0;
      w_beat_r <= '0;
      w_count_r <= '0;
      w_row_bad_r <= 1'b0;
      write_ptr_r <= '0;
    end else begin
      if (load) begin
        w_loaded_r <= 1'b1;
        w_refused_r <= next_refused;
        w_action_r <= next_mem == MEM_ACTION;
        w_four_r <= four_beat(next_mem);
        w_mem_r <= next_mem;
        w_pipeline_r <= next_pipeline;
        w_len_r <= i_load_len;
      end else if (w_handshake && burst_end) begin
        w_loaded_r <= 1'b0;
      end
      if (load || w_handshake && row_end) begin
        w_position_r <= next_position;
        w_mem_id_r <= next_mem_id;
        w_target_row_r <= next_row;
      end

      if (w_handshake) begin
        w_count_r <= burst_end ? 8'd0 : w_count_r + 8'd1;
        w_beat_r <= row_end || burst_end ? 2'd0 : w_beat_r + 2'd1;
        w_row_bad_r <= !row_end && !burst_end && row_bad;
        if (burst_end) begin
          write_ptr_r <= write_ptr_r + BURST_TAG_W'(1);
        end
      end
    end
  end

  // leading beats of a four-beat row
  always_ff @(posedge i_clk) begin
    for (int k = 0; k < HELD_BEATS; k++) begin
      if (w_handshake && !w_refused_r && w_beat_r == 2'(k) && !row_end) begin
        beat_r[k] <= i_img_wdata;
      end
    end
  end

  // finished row, with the action words packed from their 32-bit stride
  logic [MAX_ROW_DATA_W-1:0] row_data;

  always_comb begin
    if (w_action_r) begin
      row_data = '0;
      for (int w = 0; w < ACTION_WORDS; w++) begin
        row_data[w*ACTION_DATA_W+:ACTION_DATA_W] = i_img_wdata[w*ACTION_STRIDE+:ACTION_DATA_W];
      end
    end else if (w_four_r) begin
      row_data = {i_img_wdata, beat_r[2], beat_r[1], beat_r[0]};
    end else begin
      row_data = MAX_ROW_DATA_W'(i_img_wdata);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_r.valid <= 1'b0;
      row_r.mem_id <= '0;
      row_r.row <= '0;
      row_r.tag <= '0;
    end else begin
      if (row_finish) begin
        row_r.valid <= 1'b1;
        row_r.mem_id <= w_mem_id_r;
        row_r.row <= w_target_row_r;
        row_r.tag <= write_ptr_r;
      end else if (i_row_ready) begin
        row_r.valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (row_finish) begin
      row_r.data <= row_data;
    end
  end

  assign o_row = row_r;
  assign o_tag = write_ptr_r;
  assign o_burst_done = w_handshake && burst_end;
  assign o_row_discard = row_discard;

`ifndef SYNTHESIS
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_img_wvalid && !o_img_wready |=> i_img_wvalid &&
      $stable(
      {i_img_wdata, i_img_wstrb, i_img_wlast}
  ));

  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_handshake |-> i_img_wlast == burst_end);

  a_row_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      row_finish |-> !row_r.valid || i_row_ready);

  a_action_single_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_handshake && w_action_r |-> row_end && w_beat_r == '0);
`endif

endmodule
