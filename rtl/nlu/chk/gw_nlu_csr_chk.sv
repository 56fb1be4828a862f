module gw_nlu_csr_chk
  import gw_pkg::*;
  import gw_nlu_pkg::*;
#(
    parameter int COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // APB
    input logic [APB_ADDR_W-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    input logic pready,
    input logic pslverr,

    // descriptors and records
    input logic desc_valid,
    input logic desc_ready,
    input nlu_desc_t desc,
    input logic done_valid,
    input logic [LAYER_W-1:0] done_layer,
    input cause_e done_cause,
    input logic [STAT_W-1:0] done_saturated,
    input logic abort,

    // internal state
    input logic push_accept,
    input logic record_pop,
    input logic record_valid,
    input logic desc_in_ready,
    input logic pending_in_ready,
    input logic record_in_ready,
    input logic [COUNT_W-1:0] desc_count,
    input logic [COUNT_W-1:0] pending_count,
    input logic [COUNT_W-1:0] record_count
);

  localparam logic [APB_ADDR_W-1:2] PUSH_WORD = 10'h01c;
  localparam int PUSH_WAIT_MAX = 64;
  localparam int WAIT_W = 8;

  logic is_push;
  logic [WAIT_W-1:0] wait_count;
  logic [LAYER_W-1:0] push_layer;
  logic [LAYER_W-1:0] issue_layer;
  logic [LAYER_W-1:0] oldest_layer;

  assign is_push = pwrite && (paddr[APB_ADDR_W-1:2] == PUSH_WORD);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_count   <= '0;
      push_layer   <= '0;
      issue_layer  <= '0;
      oldest_layer <= '0;
    end else begin
      if (psel && penable && !pready) begin
        wait_count <= wait_count + 1'b1;
      end else begin
        wait_count <= '0;
      end
      if (push_accept) begin
        push_layer <= push_layer + 1'b1;
      end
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

  // no transfer completes in reset
  assert property (@(posedge clk) !rst_n |-> !pready);

  // APB completer
  assert property (pready |-> psel && penable);
  assert property (pslverr |-> pready);
  assert property (pslverr |-> is_push);
  assert property (psel && !penable && !is_push |=> pready);
  assert property (32'(wait_count) <= PUSH_WAIT_MAX);
  assert property (push_accept |-> psel && penable && is_push && !pready);
  assert property (push_accept |=> pready && !pslverr);

  // APB requester
  assert property (psel && !penable |=> psel && penable);
  assert property (psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  // descriptor handshake
  assert property (desc_valid && !desc_ready |=> desc_valid && $stable(desc));
  assert property (desc_valid && desc_ready |-> desc.layer == issue_layer);
  assert property (desc_valid |-> desc.in_base <= desc.in_last);
  assert property (desc_valid |-> desc.out_base <= desc.out_last);

  // slots and queues
  assert property (32'(pending_count) + 32'(record_count) <= QUEUE_DEPTH);
  assert property (desc_count <= pending_count);
  assert property (desc_valid == (desc_count != '0));
  assert property (push_layer - issue_layer == LAYER_W'(desc_count));
  assert property (push_accept |-> desc_in_ready && pending_in_ready);
  assert property (push_accept |-> 32'(pending_count) + 32'(record_count) < QUEUE_DEPTH);
  assert property (done_valid |-> record_in_ready);
  assert property (record_valid == (record_count != '0));

  // records in push order, never for a descriptor still queued
  assert property (done_valid |-> pending_count != '0);
  assert property (done_valid |-> done_layer == oldest_layer);
  assert property (done_valid && (done_cause != CAUSE_CANCELLED) |-> desc_count < pending_count);
  assert property (done_valid && (done_cause == CAUSE_CANCELLED) |-> done_saturated == '0);
  assert property (done_valid |-> done_cause inside {CAUSE_OK, CAUSE_SLVERR, CAUSE_DECERR,
                                                     CAUSE_ABORT, CAUSE_CANCELLED});
  assert property (record_pop && record_valid |=> record_count == $past(
      record_count
  ) - 1'b1 + COUNT_W'($past(
      done_valid
  )));

  // abort pulse
  assert property (abort |=> !abort);
  assert property (abort |-> $past(pending_count) != '0);

endmodule

bind gw_nlu_csr gw_nlu_csr_chk u_gw_nlu_csr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .paddr(apb.paddr),
    .psel(apb.psel),
    .penable(apb.penable),
    .pwrite(apb.pwrite),
    .pwdata(apb.pwdata),
    .pstrb(apb.pstrb),
    .pready(apb.pready),
    .pslverr(apb.pslverr),
    .desc_valid(desc.desc_valid),
    .desc_ready(desc.desc_ready),
    .desc(desc.desc),
    .done_valid(desc.done_valid),
    .done_layer(desc.done.layer),
    .done_cause(desc.done.cause),
    .done_saturated(desc.done.saturated),
    .abort(desc.abort_req),
    .push_accept(push_accept),
    .record_pop(record_pop),
    .record_valid(record_valid),
    .desc_in_ready(desc_in_ready),
    .pending_in_ready(pending_in_ready),
    .record_in_ready(record_in_ready),
    .desc_count(desc_count),
    .pending_count(pending_count),
    .record_count(record_count)
);
