module gw_nlu_csr_fv
  import gw_pkg::*;
  import gw_nlu_pkg::*;
#(
    parameter int PICK_W = 512
) (
    input logic clk,
    input logic rst_n,
    input logic [PICK_W-1:0] pick_in
);

  localparam logic [APB_ADDR_W-1:0] REG_REC_POP = 12'h08c;

  typedef nlu_desc_t fv_desc_t;

  // record causes of the abstract sequencer
  function automatic cause_e pick_cause(input logic [2:0] code);
    case (code)
      3'd1: return CAUSE_SLVERR;
      3'd2: return CAUSE_DECERR;
      3'd3: return CAUSE_ABORT;
      3'd4: return CAUSE_CANCELLED;
      default: return CAUSE_OK;
    endcase
  endfunction

  gw_apb_if apb ();
  gw_nlu_desc_if desc ();
  logic irq_done;
  logic irq_error;

  gw_nlu_csr dut (
      .clk(clk),
      .rst_n(rst_n),
      .apb(apb),
      .desc(desc),
      .irq_done(irq_done),
      .irq_error(irq_error)
  );

  `include "gw_csr_fv_env.svh"

`ifdef GW_FV_ENTRIES
  // every queue entry matches the ring of accepted pushes and every pointer pair its count
  localparam int RING_W = PTR_W - 1;
  localparam int RECORD_W = TAG_W + CAUSE_W + 2 * STAT_W;

  logic [QUEUE_DEPTH-1:0] desc_entry_ok;
  logic [QUEUE_DEPTH-1:0] pending_entry_ok;
  logic [QUEUE_DEPTH-1:0] record_entry_ok;
  logic [QUEUE_DEPTH-1:0] held_entry_ok;
  logic pointers_ok;
  logic stalled_ok;

  always_comb begin
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      logic [LAYER_W-1:0] desc_at;
      logic [LAYER_W-1:0] pending_at;
      logic [LAYER_W-1:0] record_at;
      logic [LAYER_W-1:0] held_at;
      logic [PTR_W-1:0] hand_k;
      logic [PTR_W-1:0] done_k;
      logic [PTR_W-1:0] pop_k;
      nlu_desc_t queued;
      desc_at = dut.u_queue.u_desc_fifo.rd_ptr + LAYER_W'(k);
      pending_at = dut.u_queue.u_pending_fifo.rd_ptr + LAYER_W'(k);
      record_at = dut.u_queue.u_record_fifo.rd_ptr + LAYER_W'(k);
      held_at = held_head[LAYER_W-1:0] + LAYER_W'(k);
      hand_k = hand_ptr + PTR_W'(k);
      done_k = done_ptr + PTR_W'(k);
      pop_k = pop_ptr + PTR_W'(k);
      queued = nlu_desc_t'(dut.u_queue.u_desc_fifo.entries[desc_at]);
      desc_entry_ok[k] = (k >= 32'(desc_count)) || ((queued.layer == LAYER_W'(hand_k))
          && (queued.tag == ring_tag[hand_k[RING_W-1:0]]));
      pending_entry_ok[k] = (k >= 32'(pending_count))
          || (dut.u_queue.u_pending_fifo.entries[pending_at] == ring_tag[done_k[RING_W-1:0]]);
      record_entry_ok[k] = (k >= 32'(record_count))
          || (dut.u_queue.u_record_fifo.entries[record_at] [RECORD_W-1-:TAG_W+CAUSE_W]
          == {ring_tag[pop_k[RING_W-1:0]], ring_cause[pop_k[RING_W-1:0]]});
      held_entry_ok[k] = (k >= 32'((LAYER_W + 1)'(held_tail - held_head)))
          || (held_layer[held_at] == LAYER_W'(done_k));
    end
  end

  assign pointers_ok = (dut.u_queue.u_desc_fifo.wr_ptr == dut.u_queue.u_desc_fifo.rd_ptr + LAYER_W'(desc_count))
      && (dut.u_queue.u_pending_fifo.wr_ptr == dut.u_queue.u_pending_fifo.rd_ptr + LAYER_W'(pending_count))
      && (dut.u_queue.u_record_fifo.wr_ptr == dut.u_queue.u_record_fifo.rd_ptr + LAYER_W'(record_count))
      && ((LAYER_W + 1)'(held_tail - held_head) == (LAYER_W + 1)'(hand_ptr - done_ptr))
      && (dut.next_layer == LAYER_W'(push_ptr))
      && (32'(PTR_W'(done_ptr - pop_ptr)) + 32'(PTR_W'(hand_ptr - done_ptr))
      + 32'(PTR_W'(push_ptr - hand_ptr)) == 32'(PTR_W'(push_ptr - pop_ptr)));
  assign stalled_ok = (desc_count != '0) && (stalled_desc.layer == LAYER_W'(hand_ptr))
      && (stalled_desc.tag == ring_tag[hand_ptr[RING_W-1:0]]);

  assert property (@(posedge clk) !rst_n || (desc_entry_ok == '1));
  assert property (@(posedge clk) !rst_n || (pending_entry_ok == '1));
  assert property (@(posedge clk) !rst_n || (record_entry_ok == '1));
  assert property (@(posedge clk) !rst_n || (held_entry_ok == '1));
  assert property (@(posedge clk) !rst_n || pointers_ok);
  assert property (@(posedge clk) !rst_n || !stalled || stalled_ok);
`endif

`ifdef GW_FV_REACH
  // two different descriptors pushed, handed over, completed and popped in order
  logic [TAG_W-1:0] first_tag;
  logic pops_in_order;
  logic reach;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_tag <= '0;
      pops_in_order <= 1'b1;
    end else if (record_pop) begin
      if (pop_ptr == '0) begin
        first_tag <= head_tag;
      end
      pops_in_order <= pops_in_order && (head_tag == ring_tag[pop_ptr[PTR_W-2:0]]);
    end
  end

  assign reach = (pop_ptr == PTR_W'(2)) && pops_in_order && (ring_tag[1] != first_tag);
`endif

  `include "gw_csr_fv_props.svh"

endmodule
