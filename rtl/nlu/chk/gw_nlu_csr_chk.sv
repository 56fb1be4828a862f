module gw_nlu_csr_chk
  import gw_pkg::*;
  import gw_nlu_pkg::*;
#(
    parameter int COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic desc_valid,
    input logic desc_ready,
    input logic [LAYER_W-1:0] desc_layer,
    input logic [ADDR_W-1:0] in_base,
    input logic [ADDR_W-1:0] in_last,
    input logic [ADDR_W-1:0] out_base,
    input logic [ADDR_W-1:0] out_last,
    input logic done_valid,
    input logic [LAYER_W-1:0] done_layer,
    input cause_e done_cause,
    input logic [STAT_W-1:0] done_saturated,
    input logic [COUNT_W-1:0] desc_count,
    input logic [COUNT_W-1:0] pending_count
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

  // descriptors numbered in push order, with their ranges resolved
  assert property (desc_valid && desc_ready |-> desc_layer == issue_layer);
  assert property (desc_valid |-> in_base <= in_last);
  assert property (desc_valid |-> out_base <= out_last);

  // records in push order, never for a descriptor still queued
  assert property (done_valid |-> done_layer == oldest_layer);
  assert property (done_valid && (done_cause != CAUSE_CANCELLED) |-> desc_count < pending_count);
  assert property (done_valid && (done_cause == CAUSE_CANCELLED) |-> done_saturated == '0);
  assert property (done_valid |-> done_cause inside {CAUSE_OK, CAUSE_SLVERR, CAUSE_DECERR,
                                                     CAUSE_ABORT, CAUSE_CANCELLED});

endmodule

bind gw_nlu_csr gw_nlu_csr_chk u_gw_nlu_csr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .desc_valid(desc.desc_valid),
    .desc_ready(desc.desc_ready),
    .desc_layer(desc.desc.layer),
    .in_base(desc.desc.in_base),
    .in_last(desc.desc.in_last),
    .out_base(desc.desc.out_base),
    .out_last(desc.desc.out_last),
    .done_valid(desc.done_valid),
    .done_layer(desc.done.layer),
    .done_cause(desc.done.cause),
    .done_saturated(desc.done.saturated),
    .desc_count(u_queue.desc_count),
    .pending_count(pending_count)
);
