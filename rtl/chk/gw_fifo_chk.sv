module gw_fifo_chk #(
    parameter int DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic in_valid,
    input logic in_ready,
    input logic out_valid,
    input logic out_ready,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // occupancy bounds
  assert property (32'(count) <= DEPTH);
  assert property (in_valid && in_ready && !(out_valid && out_ready) |=> count == $past(count) + 1);
  assert property (out_valid && out_ready && !(in_valid && in_ready) |=> count == $past(count) - 1);

  // no write when full, no read when empty
  assert property (32'(count) == DEPTH |-> !in_ready);
  assert property (count == 0 |-> !out_valid);

endmodule

bind gw_fifo gw_fifo_chk #(
    .DEPTH(DEPTH)
) u_gw_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .in_valid(in_valid),
    .in_ready(in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count(count)
);
