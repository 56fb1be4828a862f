module gw_nlu_seq_chk
  import gw_pkg::*;
  import gw_nlu_pkg::*;
  import gw_nlu_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // handshakes
    input logic desc_valid,
    input logic desc_ready,
    input logic [LAYER_W-1:0] desc_layer,
    input logic [LAYER_W-1:0] next_layer,
    input logic rd_valid,
    input logic rd_ready,
    input rd_req_t rd_req,
    input logic cmd_valid,
    input logic cmd_ready,
    input nlu_cmd_t cmd,
    input logic wr_valid,
    input logic wr_ready,
    input wr_req_t wr_req,
    input logic wr_across,
    input logic wr_src_done,
    input logic wr_done,
    input logic eval_valid,
    input logic eval_ready,
    input nlu_table_req_t eval_req,
    input logic [LAYER_W-1:0] fill_layer,
    input logic [NLU_PLANS-1:0] retired,

    // commands, of which only the fields under check are read
    input logic issue_fire,
    /* verilator lint_off UNUSEDSIGNAL */
    input issue_t issue,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic slot_take,
    input logic [OSLOT_W-1:0] slot_next,
    input logic [OSLOTS-1:0] slot_busy,
    input logic src_valid,
    input logic done_fifo_valid,

    // retirements
    input logic retire_valid,
    input logic [LAYER_W-1:0] retire_layer,
    input nlu_pass_e retire_pass,
    input logic retire_take,
    input logic ready_push,
    input logic ready_room,
    /* verilator lint_off UNUSEDSIGNAL */
    input pending_t retire_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    // drain and records
    input logic [QUEUE_DEPTH-1:0] squash,
    input logic draining,
    input logic quiet,
    input logic done_valid,
    input logic [LAYER_W-1:0] done_layer,
    input cause_e done_cause,

    // abort against the descriptors held
    input logic abort,
    input logic [NLU_PLANS-1:0] alloc,
    /* verilator lint_off UNUSEDSIGNAL */
    input nlu_desc_t [NLU_PLANS-1:0] descs
    /* verilator lint_on UNUSEDSIGNAL */
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  logic [  ROW_BYTES_W:0] out_row_bytes;
  logic [ROW_BYTES_W-4:0] out_row_words;

  assign out_row_bytes = (ROW_BYTES_W + 1)'(issue.cmd.row_bytes) << issue.cmd.out16;
  assign out_row_words = out_row_bytes[ROW_BYTES_W:5] + (ROW_BYTES_W - 3)'(out_row_bytes[4:0] != '0);

  // requests hold until taken
  assert property (rd_valid && !rd_ready |=> rd_valid && $stable(rd_req));
  assert property (cmd_valid && !cmd_ready |=> cmd_valid && $stable(cmd));
  assert property (wr_valid && !wr_ready |=> wr_valid && $stable(wr_req) && $stable(wr_across));
  assert property (eval_valid && !eval_ready |=> eval_valid && $stable(eval_req));

  // descriptors arrive with consecutive layer numbers
  assert property (desc_valid && desc_ready |-> desc_layer == next_layer);

  // every command goes out with its read, with the same rows
  assert property (issue_fire |-> issue.rd.layer == issue.cmd.layer && issue.rd.rows == issue.cmd.rows
                   && issue.rd.row_bytes == issue.cmd.row_bytes && issue.rd.client == CLIENT_ACT);
  assert property (issue_fire |-> issue.cmd.rows != '0 && issue.cmd.row_bytes != '0);
  assert property (issue_fire && issue.cmd.per_lane |->
      issue.cmd.slot_base[LANE_IDX_W-1:0] == '0 && issue.cmd.slot_step[LANE_IDX_W-1:0] == '0);
  assert property (issue_fire && issue.has_write |->
      32'(issue.cmd.rows) * 32'(out_row_words) <= OSLOT_WORDS);
  assert property (issue_fire |-> issue.has_write == (issue.cmd.pass inside {PASS_ELEM, PASS_OUT}));

  // softmax pass order: after MAX(g), OUT(g - 1) and SUM(g) issue in turn by input bytes
  logic [1:0] out_pending;
  logic out_due;
  logic sum_due;
  logic [31:0] out_issued;
  logic [31:0] sum_issued;
  logic [31:0] issue_bytes;

  assign issue_bytes = 32'(issue.cmd.rows) * 32'(issue.cmd.row_bytes);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      out_pending <= '0;
      out_due <= 1'b0;
      sum_due <= 1'b0;
      out_issued <= '0;
      sum_issued <= '0;
    end else if (issue_fire) begin
      case (issue.cmd.pass)
        PASS_MAX: begin
          if (issue.cmd.group_last) begin
            out_due <= out_pending != '0;
            sum_due <= 1'b1;
            out_issued <= '0;
            sum_issued <= '0;
          end
        end
        PASS_SUM: begin
          sum_issued <= sum_issued + issue_bytes;
          if (issue.cmd.group_last) begin
            sum_due <= 1'b0;
            out_pending <= out_pending + 1'b1;
          end
        end
        PASS_OUT: begin
          out_issued <= out_issued + issue_bytes;
          if (issue.cmd.group_last) begin
            out_due <= 1'b0;
            out_pending <= out_pending - 1'b1;
          end
        end
        default: ;
      endcase
    end
  end

  assert property (issue_fire && out_due && sum_due |->
      (issue.cmd.pass == PASS_OUT) == (out_issued <= sum_issued));
  assert property (issue_fire && (out_due || sum_due) |-> issue.cmd.pass inside {PASS_SUM, PASS_OUT});
  assert property (issue_fire && issue.cmd.pass == PASS_OUT |-> out_pending != '0);

  // a slot is taken only while free, and by the command that names it
  assert property (slot_take |-> !slot_busy[slot_next]);
  assert property (slot_take |-> issue_fire && issue.cmd.oslot == slot_next);
  assert property (issue_fire && issue.has_write |-> slot_take);

  // every slot is free after reset and after a flush
  assert property (disable iff (!rst_n) $past(!rst_n || flush) |-> slot_busy == '0);

  // nothing new for a squashed descriptor, judged by the squash bits of the cycle a request is loaded
  logic [QUEUE_DEPTH-1:0] squash_before;
  logic [LAYER_W-1:0] fill_layer_before;

  always_ff @(posedge clk) begin
    squash_before <= squash;
    fill_layer_before <= fill_layer;
  end

  assert property (issue_fire |-> !squash[issue.cmd.layer]);
  assert property (eval_valid && !$past(eval_valid) |-> !squash_before[fill_layer_before]);
  assert property (wr_valid && !$past(wr_valid) |-> !squash_before[wr_req.layer]);

  // writes name word 0 of a slot's bank
  assert property (wr_valid |-> !wr_across && wr_req.src[OBUF_LAW-1:0] == '0
                   && 32'(wr_req.src[OBUF_AW-1:OBUF_LAW]) < OSLOTS);

  // pulses of gw_dma always find their request
  assert property (wr_src_done |-> src_valid);
  assert property (wr_done |-> done_fifo_valid);

  // retirements of live descriptors come in command order
  assert property (retire_valid && !squash[retire_layer] |->
      retire_take && retire_entry.layer == retire_layer && retire_entry.pass == retire_pass);

  // the ready FIFO of gw_nlu_seq_write is pushed without a look at its room
  assert property (ready_push |-> ready_room);

  // squash only grows while draining, and the flush finds every queue empty
  assert property (draining |=> (($past(squash) & ~squash) == '0));
  assert property (disable iff (!rst_n) flush |-> quiet);

  // one record per descriptor, in push order
  logic [LAYER_W-1:0] record_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_next <= '0;
    end else if (done_valid) begin
      record_next <= done_layer + 1'b1;
    end
  end

  assert property (done_valid |-> done_layer == record_next);

  // a descriptor that had left the queue when an abort came is CANCELLED only behind a failing one
  logic [QUEUE_DEPTH-1:0] held_at_abort;
  logic error_recorded;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      held_at_abort  <= '0;
      error_recorded <= 1'b0;
    end else begin
      if (done_valid) begin
        held_at_abort[done_layer] <= 1'b0;
        if (done_cause inside {CAUSE_SLVERR, CAUSE_DECERR}) begin
          error_recorded <= 1'b1;
        end
      end
      if (abort) begin
        for (int p = 0; p < NLU_PLANS; p++) begin
          if (alloc[p]) begin
            held_at_abort[descs[p].layer] <= 1'b1;
          end
        end
      end
    end
  end

  assert property (done_valid && done_cause == CAUSE_CANCELLED && held_at_abort[done_layer]
                   |-> error_recorded);

  // table sets, each from its fill until its descriptor has retired every command
  logic eval_take;
  logic [TABLE_SETS-1:0] set_in_use;

  assign eval_take = eval_valid && eval_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      set_in_use <= '0;
    end else begin
      for (int s = 0; s < TABLE_SETS; s++) begin
        if (set_in_use[s] && retired[s]) begin
          set_in_use[s] <= 1'b0;
        end
      end
      if (eval_take) begin
        set_in_use[eval_req.tset] <= 1'b1;
      end
    end
  end

  assert property (eval_take |-> eval_req.tset == fill_layer[TSET_W-1:0]);
  assert property (eval_take |-> !set_in_use[eval_req.tset]);
  assert property (issue_fire |-> issue.cmd.tset == issue.cmd.layer[TSET_W-1:0]);
  assert property (issue_fire |-> set_in_use[issue.cmd.tset]);

  // an ABORTED or CANCELLED record frees its plan entry before the flush, while the set stays in use
  for (genvar s = 0; s < TABLE_SETS; s++) begin : g_set_owner
    assert property (!draining && set_in_use[s] |-> alloc[s]);
  end

endmodule

bind gw_nlu_seq gw_nlu_seq_chk u_gw_nlu_seq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .desc_valid(desc.desc_valid),
    .desc_ready(desc.desc_ready),
    .desc_layer(desc.desc.layer),
    .next_layer(next_layer),
    .rd_valid(rd_req.valid),
    .rd_ready(rd_req.ready),
    .rd_req(rd_req.req),
    .cmd_valid(cmd.valid),
    .cmd_ready(cmd.ready),
    .cmd(cmd.cmd),
    .wr_valid(wr_req.valid),
    .wr_ready(wr_req.ready),
    .wr_req(wr_req.req),
    .wr_across(wr_req.across),
    .wr_src_done(wr_req.src_done),
    .wr_done(wr_req.done),
    .eval_valid(eval.req_valid),
    .eval_ready(eval.req_ready),
    .eval_req(eval.req),
    .fill_layer(u_progress.fill_layer),
    .retired(u_progress.retired),
    .issue_fire(issue_fire),
    .issue(issue),
    .slot_take(slot_take),
    .slot_next(slot_next),
    .slot_busy(slot_busy),
    .src_valid(u_write.src_valid),
    .done_fifo_valid(u_write.done_valid),
    .retire_valid(retire.valid),
    .retire_layer(retire.layer),
    .retire_pass(retire.pass),
    .retire_take(retire_take),
    .ready_push(u_write.ready_push),
    .ready_room(u_write.ready_room),
    .retire_entry(retire_entry),
    .squash(squash),
    .draining(desc.draining),
    .quiet(quiet),
    .done_valid(desc.done_valid),
    .done_layer(desc.done.layer),
    .done_cause(desc.done.cause),
    .abort(desc.abort_req),
    .alloc(alloc),
    .descs(descs)
);
