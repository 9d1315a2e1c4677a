module sk_img_data
  import sk_pkg::*;
#(
    parameter int LEAF_SIZE = 8,
    parameter int TAG_W = 3,
    parameter int FIRST_W = ROW_W + 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic [  IMG_DATA_W-1:0] i_img_wdata,
    input  logic [IMG_DATA_W/8-1:0] i_img_wstrb,
    input  logic                    i_img_wlast,
    input  logic                    i_img_wvalid,
    output logic                    o_img_wready,

    output logic [  TAG_W-1:0] o_load_tag,
    input  logic               i_load_ready,
    input  logic               i_load_refused,
    input  mem_e               i_load_mem,
    input  logic [ TREE_W-1:0] i_load_pipeline,
    input  logic [FIRST_W-1:0] i_load_first,
    input  logic [        7:0] i_load_len,

    output logic [TAG_W-1:0] o_tag,
    output logic             o_burst_done,
    output logic             o_row_discard,

    output logic o_beat_valid,
    output logic o_beat_action,
    output logic [MAX_TREES-1:0][TREE_MEMS-1:0] o_beat_select,
    output logic [1:0] o_beat_index,
    output logic o_beat_last,
    output logic o_beat_keep,
    output logic [ROW_W-1:0] o_beat_row,
    output logic [TAG_W-1:0] o_beat_tag,
    output logic [IMG_DATA_W-1:0] o_beat_data,

    input logic [MAX_TREES-1:0][TREE_MEMS-1:0] i_busy,
    input logic i_action_busy
);

  localparam int LEAF_LOG = $clog2(LEAF_SIZE);

  function automatic logic four_beat(mem_e mem);
    return mem inside {[MEM_SPLIT0 : MEM_LEAF]};
  endfunction

  // write data, one burst at a time in address order
  // the current row's memory is kept as a one-hot select, so WREADY starts at registers
  logic w_loaded_r;
  logic w_refused_r;
  logic w_action_r;
  logic w_four_r;
  mem_e w_mem_r;
  logic [TREE_W-1:0] w_pipeline_r;
  logic [7:0] w_len_r;
  logic [FIRST_W-1:0] w_position_r;
  logic [MAX_TREES-1:0][TREE_MEMS-1:0] w_select_r;
  logic [ROW_W-1:0] w_target_row_r;
  logic [1:0] w_beat_r;
  logic [7:0] w_count_r;
  logic w_row_bad_r;
  logic [TAG_W-1:0] write_ptr_r;

  logic [TAG_W-1:0] current;
  logic row_end;
  logic burst_end;
  logic target_busy;
  logic w_ready;
  logic w_handshake;
  logic row_bad;
  logic row_discard;
  logic [TAG_W-1:0] load_ptr;
  logic load;
  logic [FIRST_W-1:0] next_position;
  mem_e next_mem;
  logic [TREE_W-1:0] next_pipeline;
  logic next_refused;
  logic [MAX_TREES-1:0][TREE_MEMS-1:0] next_select;
  logic [ROW_W-1:0] next_row;

  assign current = write_ptr_r;
  assign row_end = !w_four_r || w_beat_r == 2'd3;
  assign burst_end = w_count_r == w_len_r;
  assign target_busy = w_action_r ? i_action_busy : (w_select_r & i_busy) != '0;
  assign w_ready = w_loaded_r && (w_refused_r || !target_busy);
  assign w_handshake = w_ready && i_img_wvalid;
  assign row_bad = w_row_bad_r || !(&i_img_wstrb);
  assign row_discard = w_handshake && !w_refused_r && row_end && row_bad;

  assign o_img_wready = i_rst_n && w_ready;

  assign o_beat_valid = w_handshake && !w_refused_r;
  assign o_beat_action = w_action_r;
  assign o_beat_select = w_select_r;
  assign o_beat_index = w_beat_r;
  assign o_beat_last = row_end;
  assign o_beat_keep = !row_bad;
  assign o_beat_row = w_target_row_r;
  assign o_beat_tag = current;
  assign o_beat_data = i_img_wdata;

  // next burst once the current one ends, or the oldest one when none is loaded
  assign load_ptr = w_loaded_r ? write_ptr_r + TAG_W'(1) : write_ptr_r;
  assign load = (!w_loaded_r || w_handshake && burst_end) && i_load_ready;

  // target row of the next row written, from the burst start or one past the current row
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
    next_select = '0;
    if (next_mem == MEM_LEAF) begin
      next_row = ROW_W'(next_position >> LEAF_LOG);
      next_select[next_pipeline][4'(LOCAL_LEAF0)+4'(next_position[LEAF_LOG-1:0])] = 1'b1;
    end else begin
      next_row = next_position[ROW_W-1:0];
      next_select[next_pipeline][{1'b0, next_mem[2:0]}] = 1'b1;
    end
    if (next_refused || next_mem == MEM_ACTION) begin
      next_select = '0;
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
      w_select_r <= '0;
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
        w_select_r <= next_select;
        w_target_row_r <= next_row;
      end

      if (w_handshake) begin
        w_count_r <= burst_end ? 8'd0 : w_count_r + 8'd1;
        w_beat_r <= row_end || burst_end ? 2'd0 : w_beat_r + 2'd1;
        w_row_bad_r <= !row_end && !burst_end && row_bad;
        if (burst_end) begin
          write_ptr_r <= write_ptr_r + TAG_W'(1);
        end
      end
    end
  end

  assign o_load_tag = load_ptr;
  assign o_tag = current;
  assign o_burst_done = w_handshake && burst_end;
  assign o_row_discard = row_discard;

`ifndef SYNTHESIS
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_img_wvalid && !o_img_wready |=> i_img_wvalid &&
      $stable(
      {i_img_wdata, i_img_wstrb, i_img_wlast}
  ));

  a_wlast :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_handshake |-> i_img_wlast == burst_end);
`endif

endmodule
