module gw_nlu_reduce_tree
  import gw_pkg::*;
  import gw_nlu_pkg::*;
  import gw_nlu_reduce_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic in_valid,
    input sum_info_t in_info,
    input logic [NLU_LANES-1:0][ENTRY_W-1:0] in_entry,

    output logic out_valid,
    output sum_info_t out_info,
    output logic [NLU_LANES-1:0][INC_W-1:0] out_value
);

  // a per-row beat folds its lanes in place, one level per stage
  logic [TREE_LEVELS:0] tree_valid;
  sum_info_t [TREE_LEVELS:0] tree_info;
  logic [TREE_LEVELS:0][NLU_LANES-1:0][INC_W-1:0] tree_value;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      tree_valid <= '0;
    end else begin
      tree_valid <= {tree_valid[TREE_LEVELS-1:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      tree_info[0] <= in_info;
      for (int lane = 0; lane < NLU_LANES; lane++) begin
        tree_value[0][lane] <= in_info.lane_valid[lane] ? INC_W'(in_entry[lane]) : '0;
      end
    end
  end

  for (genvar level = 1; level <= TREE_LEVELS; level++) begin : g_tree
    always_ff @(posedge clk) begin
      if (tree_valid[level-1]) begin
        tree_info[level] <= tree_info[level-1];
        for (int node = 0; node < NLU_LANES; node++) begin
          if (tree_info[level-1].per_lane) begin
            tree_value[level][node] <= tree_value[level-1][node];
          end else if (node < (NLU_LANES >> level)) begin
            tree_value[level][node] <= tree_value[level-1][2*node] + tree_value[level-1][2*node+1];
          end else begin
            tree_value[level][node] <= '0;
          end
        end
      end
    end
  end

  assign out_valid = tree_valid[TREE_LEVELS];
  assign out_info  = tree_info[TREE_LEVELS];
  assign out_value = tree_value[TREE_LEVELS];

endmodule
