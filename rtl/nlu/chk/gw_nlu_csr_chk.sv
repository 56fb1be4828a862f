module gw_nlu_csr_chk
  import gw_pkg::*;
  import gw_nlu_pkg::*;
#(
    parameter int COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic desc_valid,
    input logic [ADDR_W-1:0] in_base,
    input logic [ADDR_W-1:0] in_last,
    input logic [ADDR_W-1:0] out_base,
    input logic [ADDR_W-1:0] out_last,
    input logic done_valid,
    input cause_e done_cause,
    input logic [STAT_W-1:0] done_saturated,
    input logic [COUNT_W-1:0] desc_count,
    input logic [COUNT_W-1:0] pending_count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ranges resolved by the push checks
  assert property (desc_valid |-> in_base <= in_last);
  assert property (desc_valid |-> out_base <= out_last);

  // records never for a descriptor still queued, except CANCELLED
  assert property (done_valid && (done_cause != CAUSE_CANCELLED) |-> desc_count < pending_count);
  assert property (done_valid && (done_cause == CAUSE_CANCELLED) |-> done_saturated == '0);
  assert property (done_valid |-> done_cause inside {CAUSE_OK, CAUSE_SLVERR, CAUSE_DECERR,
                                                     CAUSE_ABORT, CAUSE_CANCELLED});

endmodule

bind gw_nlu_csr gw_csr_order_chk u_gw_csr_order_chk (
    .clk(clk),
    .rst_n(rst_n),
    .desc_valid(desc.desc_valid),
    .desc_ready(desc.desc_ready),
    .desc_layer(desc.desc.layer),
    .done_valid(desc.done_valid),
    .done_layer(desc.done.layer)
);

bind gw_nlu_csr gw_nlu_csr_chk u_gw_nlu_csr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .desc_valid(desc.desc_valid),
    .in_base(desc.desc.in_base),
    .in_last(desc.desc.in_last),
    .out_base(desc.desc.out_base),
    .out_last(desc.desc.out_last),
    .done_valid(desc.done_valid),
    .done_cause(desc.done.cause),
    .done_saturated(desc.done.saturated),
    .desc_count(u_queue.desc_count),
    .pending_count(pending_count)
);
