module gw_nlu_seq
  import gw_pkg::*;
  import gw_nlu_pkg::*;
  import gw_nlu_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    gw_nlu_desc_if.seq desc,
    gw_rd_req_if.seq rd_req,
    gw_wr_req_if.seq wr_req,
    gw_dma_ctl_if.seq dma_ctl,
    gw_nlu_cmd_if.seq cmd,
    gw_nlu_retire_if.seq retire,
    gw_nlu_eval_if.seq eval
);

  // descriptors
  logic pop;
  logic pop_cancel;
  logic [LAYER_W-1:0] pop_layer;
  logic [LAYER_W-1:0] next_layer;
  logic admit_busy;
  logic pop_enable;
  logic take;
  logic release_valid;
  logic [NLU_PLAN_W-1:0] release_plan;
  logic alloc_valid;
  logic [NLU_PLAN_W-1:0] alloc_plan;
  logic [NLU_PLANS-1:0] alloc;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NLU_PLANS-1:0] planned;
  /* verilator lint_on UNUSEDSIGNAL */
  nlu_desc_t [NLU_PLANS-1:0] descs;
  logic [NLU_PLANS-1:0] complete;
  logic [NLU_PLANS-1:0] read_go;
  logic [NLU_PLANS-1:0] write_go;
  logic [NLU_PLANS-1:0] filled;
  logic fill_idle;

  // commands
  logic slot_free;
  logic [OSLOT_W-1:0] slot_next;
  logic slot_take;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [OSLOTS-1:0] slot_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic issue_ready;
  logic issue_fire;
  issue_t issue;
  pending_t issue_entry;
  logic issue_room;
  logic rd_room;
  logic cmd_room;
  /* verilator lint_off UNUSEDSIGNAL */
  logic walk_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic walk_done;
  logic [NLU_PLAN_W-1:0] walk_done_plan;

  // retirement and writes
  logic retire_take;
  pending_t retire_entry;
  logic write_done;
  logic [NLU_PLAN_W-1:0] write_done_plan;
  logic write_error;
  logic [LAYER_W-1:0] write_error_layer;
  logic write_idle;
  logic layer_complete;
  logic [NLU_PLAN_W-1:0] layer_complete_plan;
  logic [NLU_PLANS-1:0][STAT_W-1:0] saturated;

  // drain and records
  logic [QUEUE_DEPTH-1:0] squash;
  logic flush;
  logic quiet;

  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(3)-1:0] rd_count;
  logic [$clog2(3)-1:0] cmd_count;
  /* verilator lint_on UNUSEDSIGNAL */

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
      .complete(complete),
      .read_go(read_go),
      .write_go(write_go)
  );

  gw_nlu_seq_walk u_walk (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .next_layer(next_layer),
      .squash(squash),
      .alloc(alloc),
      .read_go(read_go),
      .filled(filled),
      .descs(descs),
      .slot_free(slot_free),
      .slot_next(slot_next),
      .slot_take(slot_take),
      .issue_ready(issue_ready),
      .issue_fire(issue_fire),
      .issue(issue),
      .walk_done(walk_done),
      .walk_done_plan(walk_done_plan),
      .busy(walk_busy)
  );

  // every command goes out with its read, each through its own two-entry queue
  assign issue_ready = rd_room && cmd_room && issue_room;

  gw_fifo #(
      .WIDTH($bits(rd_req_t)),
      .DEPTH(2)
  ) u_rd_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(issue_fire),
      .in_ready(rd_room),
      .in_data(issue.rd),
      .out_valid(rd_req.valid),
      .out_ready(rd_req.ready),
      .out_data(rd_req.req),
      .count(rd_count)
  );

  gw_fifo #(
      .WIDTH($bits(nlu_cmd_t)),
      .DEPTH(2)
  ) u_cmd_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(issue_fire),
      .in_ready(cmd_room),
      .in_data(issue.cmd),
      .out_valid(cmd.valid),
      .out_ready(cmd.ready),
      .out_data(cmd.cmd),
      .count(cmd_count)
  );

  always_comb begin
    issue_entry = '0;
    issue_entry.plan = issue.plan;
    issue_entry.layer = issue.cmd.layer;
    issue_entry.pass = issue.cmd.pass;
    issue_entry.has_write = issue.has_write;
    issue_entry.oslot = issue.cmd.oslot;
  end

  gw_nlu_seq_progress u_progress (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .next_layer(next_layer),
      .squash(squash),
      .alloc_valid(alloc_valid),
      .alloc_plan(alloc_plan),
      .alloc(alloc),
      .descs(descs),
      .fill_valid(eval.req_valid),
      .fill_ready(eval.req_ready),
      .fill_req(eval.req),
      .fill_done(eval.done),
      .filled(filled),
      .fill_idle(fill_idle),
      .issue_fire(issue_fire),
      .issue_entry(issue_entry),
      .issue_room(issue_room),
      .walk_done(walk_done),
      .walk_done_plan(walk_done_plan),
      .retire_valid(retire.valid),
      .retire_layer(retire.layer),
      .retire_saturated(retire.saturated),
      .retire_take(retire_take),
      .retire_entry(retire_entry),
      .write_done(write_done),
      .write_done_plan(write_done_plan),
      .complete(complete),
      .layer_complete(layer_complete),
      .layer_complete_plan(layer_complete_plan),
      .saturated(saturated)
  );

  gw_nlu_seq_write u_write (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .squash(squash),
      .write_go(write_go),
      .slot_free(slot_free),
      .slot_next(slot_next),
      .slot_take(slot_take),
      .slot_write(issue.wr),
      .retire_take(retire_take),
      .retire_entry(retire_entry),
      .wr_valid(wr_req.valid),
      .wr_ready(wr_req.ready),
      .wr_req(wr_req.req),
      .wr_across(wr_req.across),
      .wr_src_done(wr_req.src_done),
      .wr_done(wr_req.done),
      .wr_done_err(wr_req.done_err),
      .write_done(write_done),
      .write_done_plan(write_done_plan),
      .write_error(write_error),
      .write_error_layer(write_error_layer),
      .slot_busy(slot_busy),
      .idle(write_idle)
  );

  // the drain waits for every queue of requests this unit still holds
  assign quiet = !rd_req.valid && !cmd.valid && fill_idle && write_idle;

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
      .saturated(saturated),
      .abort(desc.abort_req),
      .dma_err_valid(dma_ctl.err_valid),
      .dma_err_layer(dma_ctl.err_layer),
      .dma_err_resp(dma_ctl.err_resp),
      .dma_err_addr(dma_ctl.err_addr),
      .write_err_valid(write_error),
      .write_err_layer(write_error_layer),
      .rd_idle(dma_ctl.rd_idle),
      .wr_idle(dma_ctl.wr_idle),
      .quiet(quiet),
      .squash(squash),
      .flush(flush),
      .draining(desc.draining),
      .idle(desc.idle),
      .done_valid(desc.done_valid),
      .done(desc.done)
  );

  assign dma_ctl.squash = squash;
  assign cmd.squash = squash;
  assign cmd.flush = flush;

endmodule
