module gw_nlu_drain_fv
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
  localparam int PLANS = gw_nlu_seq_pkg::NLU_PLANS;
  localparam int PLAN_W = gw_nlu_seq_pkg::NLU_PLAN_W;

  typedef nlu_desc_t fv_desc_t;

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

  localparam int RING_W = PTR_W - 1;

  // Free choices of the sequencer's other units and of gw_dma. A go fires only with all its bits
  // set, so that random runs see few errors and several descriptors in flight.
  typedef struct packed {
    logic [2:0] complete_go;
    logic [PLAN_W-1:0] complete_plan;
    logic [4:0] dma_err_go;
    logic [PLAN_W-1:0] dma_err_plan;
    logic dma_err_decerr;
    logic [5:0] write_err_go;
    logic [PLAN_W-1:0] write_err_plan;
    logic [1:0] rd_idle;
    logic [1:0] wr_idle;
    logic [1:0] quiet;
  } unit_pick_t;

  unit_pick_t unit_pick;

  always_comb begin
    unit_pick = unit_pick_t'(pick_in[$bits(pick_t)+:$bits(unit_pick_t)]);
  end

  // admission and completion tracking of gw_nlu_seq
  logic pop;
  logic pop_cancel;
  logic [LAYER_W-1:0] pop_layer;
  logic [LAYER_W-1:0] next_layer;
  logic admit_busy;
  logic pop_enable;
  logic take;
  logic release_valid;
  logic [PLAN_W-1:0] release_plan;
  logic alloc_valid;
  logic [PLAN_W-1:0] alloc_plan;
  logic [PLANS-1:0] alloc;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PLANS-1:0] planned;
  logic [PLANS-1:0] read_go;
  logic [PLANS-1:0] write_go;
  logic [QUEUE_DEPTH-1:0] squash;
  /* verilator lint_on UNUSEDSIGNAL */
  nlu_desc_t [PLANS-1:0] descs;
  logic flush;

  logic [PLANS-1:0] reported;
  logic [PLANS-1:0] errored;
  logic layer_complete;
  logic [PLAN_W-1:0] layer_complete_plan;
  logic dma_err_valid;
  logic [PLAN_W-1:0] dma_err_plan;
  axi_resp_e dma_err_resp;
  logic write_err_valid;
  logic [PLAN_W-1:0] write_err_plan;

  gw_nlu_seq_admit u_admit (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .desc_valid(desc.desc_valid),
      .desc_ready(desc.desc_ready),
      .desc(desc.desc),
      .pop_enable(pop_enable),
      .take(take),
      .pop(pop),
      .pop_cancel(pop_cancel),
      .pop_layer(pop_layer),
      .next_layer(next_layer),
      .busy(admit_busy),
      .release_valid(release_valid),
      .release_plan(release_plan),
      .alloc_valid(alloc_valid),
      .alloc_plan(alloc_plan),
      .alloc(alloc),
      .planned(planned),
      .descs(descs),
      .complete(reported),
      .read_go(read_go),
      .write_go(write_go)
  );

  gw_nlu_seq_track u_track (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(desc.cycle),
      .pop(pop),
      .pop_cancel(pop_cancel),
      .pop_layer(pop_layer),
      .next_layer(next_layer),
      .desc_valid(desc.desc_valid),
      .alloc(alloc),
      .admit_busy(admit_busy),
      .pop_enable(pop_enable),
      .take(take),
      .release_valid(release_valid),
      .release_plan(release_plan),
      .layer_complete(layer_complete),
      .layer_complete_plan(layer_complete_plan),
      .saturated('0),
      .abort(desc.abort_req),
      .dma_err_valid(dma_err_valid),
      .dma_err_layer(descs[dma_err_plan].layer),
      .dma_err_resp(dma_err_resp),
      .dma_err_addr('0),
      .write_err_valid(write_err_valid),
      .write_err_layer(descs[write_err_plan].layer),
      .rd_idle(|unit_pick.rd_idle),
      .wr_idle(|unit_pick.wr_idle),
      .quiet(|unit_pick.quiet),
      .squash(squash),
      .flush(flush),
      .draining(desc.draining),
      .idle(desc.idle),
      .done_valid(desc.done_valid),
      .done(desc.done)
  );

  // Completions and error responses come only for a held descriptor, and an error no later
  // than the completion, because a descriptor completes only once every response is in.
  assign layer_complete_plan = unit_pick.complete_plan;
  assign layer_complete = (&unit_pick.complete_go) && alloc[layer_complete_plan]
      && !reported[layer_complete_plan];

  assign dma_err_plan = unit_pick.dma_err_plan;
  assign dma_err_valid = (&unit_pick.dma_err_go) && alloc[dma_err_plan] && !reported[dma_err_plan];
  assign dma_err_resp = unit_pick.dma_err_decerr ? RESP_DECERR : RESP_SLVERR;

  // gw_dma reports a bad write response no later than the write unit does, so the write unit's
  // report can meet one of gw_dma's for another descriptor only once its own is in
  assign write_err_plan = unit_pick.write_err_plan;
  assign write_err_valid = (&unit_pick.write_err_go) && alloc[write_err_plan]
      && !reported[write_err_plan]
      && (!dma_err_valid || (dma_err_plan == write_err_plan) || errored[write_err_plan]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reported <= '0;
      errored  <= '0;
    end else begin
      if (alloc_valid) begin
        reported[alloc_plan] <= 1'b0;
        errored[alloc_plan]  <= 1'b0;
      end
      if (layer_complete) begin
        reported[layer_complete_plan] <= 1'b1;
      end
      if (dma_err_valid) begin
        errored[dma_err_plan] <= 1'b1;
      end
      if (write_err_valid) begin
        errored[write_err_plan] <= 1'b1;
      end
    end
  end

  // what happened to each push, by its place in the ring
  logic [RING-1:0] left_queue;
  logic [RING-1:0] finished;
  logic [RING-1:0] failed;
  logic [RING-1:0] failed_slverr;
  logic [RING-1:0] failed_decerr;
  logic [RING-1:0] failed_late;
  logic [RING-1:0] aborted;
  logic [PLANS-1:0][RING_W-1:0] plan_at;
  logic abort_write;
  logic abort_effect;
  logic abort_fresh;
  logic cancel_rest;
  logic [PTR_W-1:0] done_next;
  logic [PTR_W-1:0] pending_left;
  logic [PTR_W-1:0] pending_next;
  logic [RING-1:0] pending_left_mask;
  logic [RING_W-1:0] dma_err_at;
  logic [RING_W-1:0] write_err_at;

  // an abort takes effect with its write, and only while a descriptor is still without a record
  assign abort_write = apb.psel && apb.penable && apb.pready && apb.pwrite
      && (apb.paddr == REG_CTRL) && apb.pwdata[0];
  assign done_next = done_ptr + PTR_W'(desc.done_valid);
  assign pending_left = push_ptr - done_next;
  assign pending_next = pending_left + PTR_W'(push_accept);
  assign abort_effect = abort_write && (pending_left != '0);
  assign dma_err_at = plan_at[dma_err_plan];
  assign write_err_at = plan_at[write_err_plan];

  always_comb begin
    for (int k = 0; k < RING; k++) begin
      logic [RING_W-1:0] offset;
      offset = RING_W'(k) - done_next[RING_W-1:0];
      pending_left_mask[k] = (PTR_W'(offset) < pending_left);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_queue <= '0;
      finished <= '0;
      failed <= '0;
      failed_slverr <= '0;
      failed_decerr <= '0;
      failed_late <= '0;
      aborted <= '0;
      plan_at <= '0;
    end else begin
      if (push_accept) begin
        left_queue[push_ptr[RING_W-1:0]] <= 1'b0;
        finished[push_ptr[RING_W-1:0]] <= 1'b0;
        failed[push_ptr[RING_W-1:0]] <= 1'b0;
        failed_slverr[push_ptr[RING_W-1:0]] <= 1'b0;
        failed_decerr[push_ptr[RING_W-1:0]] <= 1'b0;
        failed_late[push_ptr[RING_W-1:0]] <= 1'b0;
        aborted[push_ptr[RING_W-1:0]] <= 1'b0;
      end

      // a descriptor taken during a drain is only cancelled
      if (desc_take && !desc.draining) begin
        left_queue[hand_ptr[RING_W-1:0]] <= 1'b1;
        plan_at[desc.desc.layer[PLAN_W-1:0]] <= hand_ptr[RING_W-1:0];
      end

      if (layer_complete) begin
        finished[plan_at[layer_complete_plan]] <= 1'b1;
      end

      // the causes of the first error cycle, either of which may win a tie
      if (dma_err_valid && !failed[dma_err_at]) begin
        failed[dma_err_at] <= 1'b1;
        failed_late[dma_err_at] <= aborted[dma_err_at];
        failed_slverr[dma_err_at] <= !unit_pick.dma_err_decerr
            || (write_err_valid && (write_err_at == dma_err_at));
        failed_decerr[dma_err_at] <= unit_pick.dma_err_decerr;
      end
      if (write_err_valid && !failed[write_err_at]
          && !(dma_err_valid && (dma_err_at == write_err_at))) begin
        failed[write_err_at] <= 1'b1;
        failed_late[write_err_at] <= aborted[write_err_at];
        failed_slverr[write_err_at] <= 1'b1;
        failed_decerr[write_err_at] <= 1'b0;
      end

      if (abort_effect) begin
        aborted <= aborted | pending_left_mask;
      end
    end
  end

  // once the failing descriptor has its record, the rest of the drain is cancelled
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_fresh <= 1'b0;
      cancel_rest <= 1'b0;
    end else begin
      abort_fresh <= abort_effect;
      if (pending_next == '0) begin
        cancel_rest <= 1'b0;
      end else if (desc.done_valid
          && ((desc.done.cause == CAUSE_SLVERR) || (desc.done.cause == CAUSE_DECERR))) begin
        cancel_rest <= 1'b1;
      end
    end
  end

  // cause of each record
  logic [RING_W-1:0] done_at;
  cause_e done_cause;
  logic ok_allowed;
  logic stop_allowed;
  logic error_allowed;
  logic cause_ok;

  assign done_at = done_ptr[RING_W-1:0];
  assign done_cause = desc.done.cause;

  always_comb begin
    ok_allowed = (done_cause == CAUSE_OK) && left_queue[done_at] && finished[done_at];
    stop_allowed = (done_cause == (left_queue[done_at] ? CAUSE_ABORT : CAUSE_CANCELLED));
    error_allowed = ((done_cause == CAUSE_SLVERR) && failed_slverr[done_at])
        || ((done_cause == CAUSE_DECERR) && failed_decerr[done_at])
        || ((done_cause == CAUSE_ABORT) && failed_late[done_at]);
    if (cancel_rest) begin
      cause_ok = (done_cause == CAUSE_CANCELLED);
    end else if (failed[done_at]) begin
      cause_ok = error_allowed;
    end else if (aborted[done_at]) begin
      // the record released just before the abort reached the sequencer
      cause_ok = stop_allowed || (abort_fresh && ok_allowed);
    end else begin
      cause_ok = ok_allowed;
    end
  end

  // drains of the cover tasks and of the simulation's counts
  logic status_draining;
  logic was_draining;
  logic released_draining;
  logic drain_end;
  logic drain_abort;
  logic drain_error;
  logic drain_ahead;
  logic [1:0] drain_aborted;
  logic [1:0] drain_cancelled;
  logic ahead_reach;
  logic behind_reach;
  logic abort_reach;

  assign status_draining = desc.draining || dut.abort_wait;
  assign drain_end = was_draining && !status_draining;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      was_draining <= 1'b0;
      released_draining <= 1'b0;
      drain_abort <= 1'b0;
      drain_error <= 1'b0;
      drain_ahead <= 1'b0;
      drain_aborted <= '0;
      drain_cancelled <= '0;
    end else begin
      was_draining <= status_draining;
      released_draining <= desc.draining;
      if (drain_end) begin
        drain_abort <= 1'b0;
        drain_error <= 1'b0;
        drain_ahead <= 1'b0;
        drain_aborted <= '0;
        drain_cancelled <= '0;
      end else begin
        if (abort_effect) begin
          drain_abort <= 1'b1;
        end
        if (desc.done_valid) begin
          if ((done_cause == CAUSE_OK) && released_draining && !drain_error) begin
            drain_ahead <= 1'b1;
          end
          if ((done_cause == CAUSE_SLVERR) || (done_cause == CAUSE_DECERR)) begin
            drain_error <= 1'b1;
          end
          if ((done_cause == CAUSE_ABORT) && (drain_aborted != '1)) begin
            drain_aborted <= drain_aborted + 1'b1;
          end
          if ((done_cause == CAUSE_CANCELLED) && left_queue[done_at] && drain_error
              && (drain_cancelled != '1)) begin
            drain_cancelled <= drain_cancelled + 1'b1;
          end
        end
      end
    end
  end

  // Error drains that end with two records, one with an OK record released during the drain
  // ahead of the failing one and one with a running descriptor cancelled behind it, and an abort
  // that ends two running descriptors.
  assign ahead_reach  = drain_end && drain_error && drain_ahead && !drain_abort;
  assign behind_reach = drain_end && drain_error && (drain_cancelled != '0) && !drain_abort;
  assign abort_reach  = drain_end && drain_abort && (drain_aborted >= 2'd2);

`ifdef GW_FV_REACH
  logic reach;

`ifdef GW_FV_REACH_ABORT
  assign reach = abort_reach;
`else
  assign reach = behind_reach;

  cover property (@(posedge clk) rst_n && ahead_reach);
`endif
`endif

  `include "gw_csr_fv_props.svh"

`ifdef FORMAL
`ifndef GW_FV_REACH
  assert property (@(posedge clk) !rst_n || !desc.done_valid || cause_ok);
`endif
`else
  int ahead_drains;
  int behind_drains;
  int abort_drains;
  int late_errors;

  always_ff @(posedge clk) begin
    ahead_drains <= ahead_drains + 32'(rst_n && ahead_reach);
    behind_drains <= behind_drains + 32'(rst_n && behind_reach);
    abort_drains <= abort_drains + 32'(rst_n && abort_reach);
    late_errors <= late_errors
        + 32'(rst_n && desc.done_valid && failed[done_at] && failed_late[done_at]);
  end

  final begin
    $display("error drains with an OK record ahead %0d, with a running one cancelled %0d",
             ahead_drains, behind_drains);
    $display("aborts of two running descriptors %0d, errors during an abort %0d", abort_drains,
             late_errors);
    if (ahead_drains == 0 || behind_drains == 0 || abort_drains == 0) begin
      $error("a drain of the cover tasks was not reached");
    end
  end

  assert property (desc.done_valid |-> cause_ok);
`endif

endmodule
