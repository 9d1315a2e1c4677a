module sk_mnt_arb
  import sk_pkg::*;
#(
    parameter int TREES = 4,
    parameter int LEAF_SIZE = 8,
    parameter int TAG_W = 3
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_beat_valid,
    input logic i_beat_action,
    input logic [MAX_TREES-1:0][TREE_MEMS-1:0] i_beat_select,
    input logic [1:0] i_beat_index,
    input logic i_beat_last,
    input logic i_beat_keep,
    input logic [ROW_W-1:0] i_beat_row,
    input logic [TAG_W-1:0] i_beat_tag,
    input logic [IMG_DATA_W-1:0] i_beat_data,

    output logic [MAX_TREES-1:0][TREE_MEMS-1:0] o_busy,
    output logic o_action_busy,
    output logic [MAX_TREES-1:0][TREE_MEMS-1:0] o_landed,
    output logic [TAG_W-1:0] o_landed_tag[MAX_TREES][TREE_MEMS],
    output logic o_action_landed,
    output logic [TAG_W-1:0] o_action_landed_tag,

    output mnt_req_t o_mnt_req[MAX_TREES][TREE_MEMS],
    input mnt_rsp_t i_mnt_rsp[MAX_TREES][TREE_MEMS],
    output mnt_req_t o_action_mnt_req,
    input mnt_rsp_t i_action_mnt_rsp,

    input mnt_req_t i_scrub_req[MAX_TREES][TREE_MEMS],
    output mnt_rsp_t o_scrub_rsp[MAX_TREES][TREE_MEMS],
    input mnt_req_t i_scrub_action_req,
    output mnt_rsp_t o_scrub_action_rsp
);

  localparam int ACTION_STRIDE = IMG_DATA_W / ACTION_WORDS;

  function automatic int mem_width(int local_index);
    if (local_index < LOCAL_SPLIT0) begin
      return CUT_DATA_W;
    end else if (local_index < LOCAL_LEAF0) begin
      return SPLIT_DATA_W;
    end
    return LEAF_DATA_W;
  endfunction

  // one row per tree memory, assembled in place
  for (genvar p = 0; p < MAX_TREES; p++) begin : g_pipe
    for (genvar m = 0; m < TREE_MEMS; m++) begin : g_mem
      if (p < TREES && (m < LOCAL_LEAF0 || m - LOCAL_LEAF0 < LEAF_SIZE)) begin : g_on
        localparam int WIDTH = mem_width(m);

        logic valid_r;
        logic [ROW_W-1:0] row_r;
        logic [TAG_W-1:0] tag_r;
        localparam int BEATS = (WIDTH + IMG_DATA_W - 1) / IMG_DATA_W;

        logic [WIDTH-1:0] data_r;
        logic select;
        logic landed;
        logic image_turn;
        logic scrub_wait_r;

        // a scrub request already shown to the memory keeps the port until granted
        assign image_turn = valid_r && !scrub_wait_r;
        assign select = i_beat_valid && i_beat_select[p][m];
        assign landed = image_turn && i_mnt_rsp[p][m].ready;

        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            scrub_wait_r <= 1'b0;
          end else begin
            scrub_wait_r <= !image_turn && i_scrub_req[p][m].valid && !i_mnt_rsp[p][m].ready;
          end
        end

        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            valid_r <= 1'b0;
          end else if (select && i_beat_last && i_beat_keep) begin
            valid_r <= 1'b1;
          end else if (landed) begin
            valid_r <= 1'b0;
          end
        end

        for (genvar k = 0; k < BEATS; k++) begin : g_slice
          localparam int LOW = k * IMG_DATA_W;
          localparam int SIZE = WIDTH - LOW < IMG_DATA_W ? WIDTH - LOW : IMG_DATA_W;

          always_ff @(posedge i_clk) begin
            if (select && i_beat_index == 2'(k)) begin
              data_r[LOW+:SIZE] <= i_beat_data[SIZE-1:0];
            end
          end
        end

        always_ff @(posedge i_clk) begin
          if (!i_rst_n) begin
            row_r <= '0;
            tag_r <= '0;
          end else if (select) begin
            row_r <= i_beat_row;
            tag_r <= i_beat_tag;
          end
        end

        // image rows go ahead of the scrubber
        always_comb begin
          if (image_turn) begin
            o_mnt_req[p][m] = '0;
            o_mnt_req[p][m].valid = 1'b1;
            o_mnt_req[p][m].write = 1'b1;
            o_mnt_req[p][m].row = row_r;
            o_mnt_req[p][m].data = MAX_ROW_DATA_W'(data_r);
          end else begin
            o_mnt_req[p][m] = i_scrub_req[p][m];
          end
          o_scrub_rsp[p][m] = i_mnt_rsp[p][m];
          o_scrub_rsp[p][m].ready = i_mnt_rsp[p][m].ready && !image_turn;
        end

        assign o_busy[p][m] = valid_r;
        assign o_landed[p][m] = landed;
        assign o_landed_tag[p][m] = tag_r;

`ifndef SYNTHESIS
        a_no_overwrite :
        assert property (@(posedge i_clk) disable iff (!i_rst_n) select |-> !valid_r);
`endif
      end else begin : g_off
        assign o_mnt_req[p][m] = '0;
        assign o_scrub_rsp[p][m] = '0;
        assign o_busy[p][m] = 1'b0;
        assign o_landed[p][m] = 1'b0;
        assign o_landed_tag[p][m] = '0;

        logic unused_port;
        assign unused_port = ^{i_mnt_rsp[p][m], i_scrub_req[p][m], i_beat_select[p][m]};
      end
    end
  end

  // action rows, four words from one beat
  logic action_valid_r;
  logic [ROW_W-1:0] action_row_r;
  logic [TAG_W-1:0] action_tag_r;
  logic [ACTION_ROW_DATA_W-1:0] action_data_r;
  logic action_select;
  logic action_landed;
  logic action_image_turn;
  logic action_scrub_wait_r;

  assign action_image_turn = action_valid_r && !action_scrub_wait_r;
  assign action_select = i_beat_valid && i_beat_action;
  assign action_landed = action_image_turn && i_action_mnt_rsp.ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      action_scrub_wait_r <= 1'b0;
    end else begin
      action_scrub_wait_r <= !action_image_turn && i_scrub_action_req.valid &&
          !i_action_mnt_rsp.ready;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      action_valid_r <= 1'b0;
    end else if (action_select && i_beat_keep) begin
      action_valid_r <= 1'b1;
    end else if (action_landed) begin
      action_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (action_select) begin
      for (int w = 0; w < ACTION_WORDS; w++) begin
        action_data_r[w*ACTION_DATA_W+:ACTION_DATA_W] <=
            i_beat_data[w*ACTION_STRIDE+:ACTION_DATA_W];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      action_row_r <= '0;
      action_tag_r <= '0;
    end else if (action_select) begin
      action_row_r <= i_beat_row;
      action_tag_r <= i_beat_tag;
    end
  end

  always_comb begin
    if (action_image_turn) begin
      o_action_mnt_req = '0;
      o_action_mnt_req.valid = 1'b1;
      o_action_mnt_req.write = 1'b1;
      o_action_mnt_req.row = action_row_r;
      o_action_mnt_req.data = MAX_ROW_DATA_W'(action_data_r);
    end else begin
      o_action_mnt_req = i_scrub_action_req;
    end
    o_scrub_action_rsp = i_action_mnt_rsp;
    o_scrub_action_rsp.ready = i_action_mnt_rsp.ready && !action_image_turn;
  end

  assign o_action_busy = action_valid_r;
  assign o_action_landed = action_landed;
  assign o_action_landed_tag = action_tag_r;

`ifndef SYNTHESIS
  a_action_no_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) action_select |-> !action_valid_r);

  a_action_single_beat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      action_select |-> i_beat_last && i_beat_index == '0);
`endif

endmodule
