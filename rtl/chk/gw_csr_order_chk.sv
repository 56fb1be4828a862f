module gw_csr_order_chk
  import gw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic desc_valid,
    input logic desc_ready,
    input logic [LAYER_W-1:0] desc_layer,
    input logic done_valid,
    input logic [LAYER_W-1:0] done_layer
);

  logic [LAYER_W-1:0] issue_layer;
  logic [LAYER_W-1:0] oldest_layer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_layer  <= '0;
      oldest_layer <= '0;
    end else begin
      if (desc_valid && desc_ready) begin
        issue_layer <= issue_layer + 1'b1;
      end
      if (done_valid) begin
        oldest_layer <= oldest_layer + 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // numbered in push order, and records in the same order
  assert property (desc_valid && desc_ready |-> desc_layer == issue_layer);
  assert property (done_valid |-> done_layer == oldest_layer);

endmodule
