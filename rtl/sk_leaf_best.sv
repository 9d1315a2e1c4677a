module sk_leaf_best
  import sk_pkg::*;
#(
    parameter int LEAF_SIZE = 8
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  tree_result_t i_candidate[LEAF_SIZE],
    input  logic         i_error,
    output tree_result_t o_result
);

  localparam int ORDER_W = PRIO_W + RULE_ID_W;

  // compare stage
  logic [LEAF_SIZE-1:0][ORDER_W-1:0] order;
  logic [LEAF_SIZE-1:0]              hit;
  logic [LEAF_SIZE-1:0]              winner_nxt;

  for (genvar column = 0; column < LEAF_SIZE; column++) begin : g_order
    assign order[column] = {i_candidate[column].prio, i_candidate[column].rule_id};
    assign hit[column]   = i_candidate[column].hit;
  end

  // every pair is compared at once, so one comparator delay finds the winner,
  // and equal orders go to the lower column
  for (genvar column = 0; column < LEAF_SIZE; column++) begin : g_winner
    logic [LEAF_SIZE-1:0] beaten;

    for (genvar other = 0; other < LEAF_SIZE; other++) begin : g_other
      if (other < column) begin : g_lower
        assign beaten[other] = hit[other] && (order[other] <= order[column]);
      end else if (other > column) begin : g_higher
        assign beaten[other] = hit[other] && (order[other] < order[column]);
      end else begin : g_self
        assign beaten[other] = 1'b0;
      end
    end

    assign winner_nxt[column] = hit[column] && !(|beaten);
  end

  logic         [LEAF_SIZE-1:0] winner_r;
  logic                         error_r;
  tree_result_t                 candidate_r[LEAF_SIZE];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      winner_r <= '0;
      error_r  <= 1'b0;
    end else begin
      winner_r <= winner_nxt;
      error_r  <= i_error;
    end
  end

  always_ff @(posedge i_clk) begin
    candidate_r <= i_candidate;
  end

  // select stage
  tree_result_t best;
  tree_result_t result_nxt;
  tree_result_t result_r;

  always_comb begin
    best = '0;
    for (int column = 0; column < LEAF_SIZE; column++) begin
      if (winner_r[column]) best = best | candidate_r[column];
    end
  end

  always_comb begin
    result_nxt = '0;
    if (error_r) result_nxt.uncorrectable = 1'b1;
    else if (|winner_r) result_nxt = best;
    result_nxt.hit = !error_r && (|winner_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) result_r <= '0;
    else result_r <= result_nxt;
  end

  assign o_result = result_r;

`ifndef SYNTHESIS
  a_one_winner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(winner_r));

  a_winner_when_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rst_n && (|hit) |=> (|winner_r));

  a_hit_or_error :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_result.hit && o_result.uncorrectable));

  for (genvar column = 0; column < LEAF_SIZE; column++) begin : g_best_check
    a_best_not_beaten :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_rst_n && hit[column] && !i_error |-> ##2 o_result.hit &&
        ({o_result.prio, o_result.rule_id} <= $past(
        order[column], 2
    )));
  end
`endif

endmodule
