module gw_csr_queue_chk
  import gw_pkg::*;
  import gw_csr_pkg::*;
#(
    parameter int DESC_W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic push_accept,
    input logic desc_valid,
    input logic desc_ready,
    input logic [DESC_W-1:0] desc,
    input logic done_valid,
    input logic record_pop,
    input logic record_valid,
    input logic desc_in_ready,
    input logic pending_in_ready,
    input logic record_in_ready,
    input logic [COUNT_W-1:0] desc_count,
    input logic [COUNT_W-1:0] pending_count,
    input logic [COUNT_W-1:0] record_count
);

  logic [LAYER_W-1:0] push_layer;
  logic [LAYER_W-1:0] issue_layer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_layer  <= '0;
      issue_layer <= '0;
    end else begin
      if (push_accept) begin
        push_layer <= push_layer + 1'b1;
      end
      if (desc_valid && desc_ready) begin
        issue_layer <= issue_layer + 1'b1;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // descriptor handshake
  assert property (desc_valid && !desc_ready |=> desc_valid && $stable(desc));

  // slots and queues
  assert property (32'(pending_count) + 32'(record_count) <= QUEUE_DEPTH);
  assert property (desc_count <= pending_count);
  assert property (desc_valid == (desc_count != '0));
  assert property (push_layer - issue_layer == LAYER_W'(desc_count));
  assert property (push_accept |-> desc_in_ready && pending_in_ready);
  assert property (push_accept |-> 32'(pending_count) + 32'(record_count) < QUEUE_DEPTH);
  assert property (done_valid |-> record_in_ready);
  assert property (record_valid == (record_count != '0));

  // a record only for a pending push, and a pop takes exactly one
  assert property (done_valid |-> pending_count != '0);
  assert property (record_pop && record_valid |=> record_count == $past(
      record_count
  ) - 1'b1 + COUNT_W'($past(
      done_valid
  )));

endmodule

bind gw_csr_queue gw_csr_queue_chk #(
    .DESC_W(DESC_W)
) u_gw_csr_queue_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push_accept(push_accept),
    .desc_valid(desc_valid),
    .desc_ready(desc_ready),
    .desc(desc),
    .done_valid(done_valid),
    .record_pop(record_pop),
    .record_valid(record_valid),
    .desc_in_ready(desc_in_ready),
    .pending_in_ready(pending_in_ready),
    .record_in_ready(record_in_ready),
    .desc_count(desc_count),
    .pending_count(pending_count),
    .record_count(record_count)
);
