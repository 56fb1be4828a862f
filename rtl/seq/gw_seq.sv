module gw_seq
  import gw_pkg::*;
  import gw_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    gw_desc_if.seq desc,
    gw_rd_req_if.seq rd_req,
    gw_wr_req_if.seq wr_req,
    gw_dma_ctl_if.seq dma_ctl,
    gw_fill_if.monitor fill_act,
    gw_fill_if.monitor fill_wgt,
    gw_fill_if.monitor fill_param,
    gw_seg_if.seq seg,
    gw_beat_if.monitor beat,
    gw_wgt_ctl_if.seq wgt_ctl,
    gw_post_ctl_if.seq post_ctl
);

  // plans
  plan_t [PLANS-1:0] plans;
  logic [PLANS-1:0] alloc;
  logic [PLANS-1:0] planned;
  logic [PLANS-1:0] read_go;
  logic [PLANS-1:0] write_go;
  slice_t [PLANS-1:0][PLANS-1:0] slices;
  logic [LAYER_W-1:0] next_layer;
  logic plan_busy;
  logic pop;
  logic pop_cancel;
  logic [LAYER_W-1:0] pop_layer;
  logic pop_enable;
  logic take;
  logic release_valid;
  logic [PLAN_W-1:0] release_plan;

  // planner to hazard bookkeeping
  logic alloc_valid;
  logic [PLAN_W-1:0] alloc_plan;
  logic [PLAN_W-1:0] plan_index;
  logic publish;
  logic record;
  plan_t plan;
  desc_t plan_desc;
  logic [ADDR_W-1:0] in_hi;
  logic [ADDR_W-1:0] wgt_hi;
  logic [ADDR_W-1:0] param_hi;
  logic [ADDR_W-1:0] out_hi;
  logic check;
  logic check_last;

  // drain
  logic flush;
  logic [QUEUE_DEPTH-1:0] squash;
  logic quiet;

  // reads per client
  logic [CLIENTS-1:0] client_end;
  logic [CLIENTS-1:0][PLAN_W-1:0] client_end_plan;
  logic [CLIENTS-1:0][COUNT_W-1:0] client_issued;
  logic [CLIENTS-1:0] client_req_end;

  // act walker
  logic act_valid;
  rd_req_t act_req;
  logic act_ack;
  logic line_end;
  logic act_free_valid;
  logic [ACT_AW:0] act_free_words;
  logic [COUNT_W-1:0] tiles_ready;
  logic [MAP_W-1:0] ready_rows;
  logic [WM_GROUP_W-1:0] chain_group;
  logic [LAYER_W-1:0] wm_layer;
  logic wm_valid;
  logic [MAP_W-1:0] wm_rows;

  // weights and parameters
  logic [COUNT_W-1:0] blocks_good;
  logic [COUNT_W-1:0] params_good;
  logic param_error;

  // output slots
  logic slot_push;
  logic [PLAN_W-1:0] slot_plan;
  logic [GROUP_W-1:0] slot_group;
  logic [MAP_W-1:0] slot_row_end;
  logic [SLOT_ROWS_W-1:0] slot_rows;
  logic [OBUF_LAW-1:0] slot_base;
  logic [OUT_CH_W-1:0] slot_chans;
  logic [OBUF_LAW:0] slot_words;
  logic [ADDR_W-1:0] slot_group_addr;
  logic [ADDR_W-1:0] slot_row_addr;
  logic slot_layer_last;
  logic slot_room;
  logic obuf_free_valid;
  logic [OBUF_LAW:0] obuf_free_words;
  logic layer_complete;
  logic [PLAN_W-1:0] layer_complete_plan;
  logic [SEG_COUNT_W-1:0] seg_inflight;
  logic write_error;
  logic [LAYER_W-1:0] write_error_layer;

  assign line_end = fill_act.valid && fill_act.ready && fill_act.line_end;
  assign client_req_end[CLIENT_ACT] = fill_act.valid && fill_act.ready && fill_act.req_end;
  assign client_req_end[CLIENT_WGT] = fill_wgt.valid && fill_wgt.ready && fill_wgt.req_end;
  assign client_req_end[CLIENT_PARAM] = fill_param.valid && fill_param.ready && fill_param.req_end;

  gw_seq_plan u_plan (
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
      .busy(plan_busy),
      .alloc(alloc),
      .alloc_valid(alloc_valid),
      .alloc_plan(alloc_plan),
      .plan_index(plan_index),
      .publish(publish),
      .record(record),
      .plan(plan),
      .plan_desc(plan_desc),
      .in_hi(in_hi),
      .wgt_hi(wgt_hi),
      .param_hi(param_hi),
      .out_hi(out_hi),
      .check(check),
      .check_last(check_last)
  );

  gw_seq_hazard u_hazard (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .alloc_valid(alloc_valid),
      .alloc_plan(alloc_plan),
      .plan_index(plan_index),
      .publish(publish),
      .record(record),
      .plan(plan),
      .cand(plan_desc),
      .cand_in_hi(in_hi),
      .cand_wgt_hi(wgt_hi),
      .cand_param_hi(param_hi),
      .cand_out_hi(out_hi),
      .check(check),
      .check_last(check_last),
      .plans(plans),
      .alloc(alloc),
      .planned(planned),
      .release_valid(release_valid),
      .release_plan(release_plan),
      .read_go(read_go),
      .write_go(write_go),
      .slices(slices),
      .client_end(client_end),
      .client_end_plan(client_end_plan),
      .client_issued(client_issued),
      .client_req_end(client_req_end)
  );

  gw_seq_act u_act (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .plans(plans),
      .read_go(read_go),
      .slices(slices),
      .alloc(alloc),
      .next_layer(next_layer),
      .squash(squash),
      .chain_group(chain_group),
      .wm_layer(wm_layer),
      .wm_valid(wm_valid),
      .wm_rows(wm_rows),
      .req_valid(act_valid),
      .req(act_req),
      .req_ack(act_ack),
      .layer_end(client_end[CLIENT_ACT]),
      .layer_end_plan(client_end_plan[CLIENT_ACT]),
      .issued(client_issued[CLIENT_ACT]),
      .line_end(line_end),
      .free_valid(act_free_valid),
      .free_words(act_free_words),
      .tiles_ready(tiles_ready),
      .ready_rows(ready_rows)
  );

  gw_seq_fetch u_fetch (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .plans(plans),
      .read_go(read_go),
      .next_layer(next_layer),
      .squash(squash),
      .act_valid(act_valid),
      .act_req(act_req),
      .act_ack(act_ack),
      .rd_valid(rd_req.valid),
      .rd_ready(rd_req.ready),
      .rd_req(rd_req.req),
      .wgt_end(client_end[CLIENT_WGT]),
      .wgt_end_plan(client_end_plan[CLIENT_WGT]),
      .wgt_issued(client_issued[CLIENT_WGT]),
      .param_end(client_end[CLIENT_PARAM]),
      .param_end_plan(client_end_plan[CLIENT_PARAM]),
      .param_issued(client_issued[CLIENT_PARAM]),
      .block_loaded(wgt_ctl.block_loaded),
      .block_bad(wgt_ctl.block_bad),
      .blocks_good(blocks_good),
      .pslot_loaded(post_ctl.pslot_loaded),
      .pslot_bad(post_ctl.pslot_bad),
      .pslot_released(post_ctl.pslot_released),
      .params_good(params_good),
      .param_error(param_error)
  );

  gw_seq_compute u_compute (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .plans(plans),
      .planned(planned),
      .next_layer(next_layer),
      .squash(squash),
      .tiles_ready(tiles_ready),
      .ready_rows(ready_rows),
      .blocks_good(blocks_good),
      .params_good(params_good),
      .obuf_free_valid(obuf_free_valid),
      .obuf_free_words(obuf_free_words),
      .slot_room(slot_room),
      .slot_push(slot_push),
      .slot_plan(slot_plan),
      .slot_group(slot_group),
      .slot_row_end(slot_row_end),
      .slot_rows(slot_rows),
      .slot_base(slot_base),
      .slot_chans(slot_chans),
      .slot_words(slot_words),
      .slot_group_addr(slot_group_addr),
      .slot_row_addr(slot_row_addr),
      .slot_layer_last(slot_layer_last),
      .seg_valid(seg.valid),
      .seg_ready(seg.ready),
      .seg(seg.seg),
      .seg_done(seg.done),
      .act_free_valid(act_free_valid),
      .act_free_words(act_free_words),
      .inflight(seg_inflight)
  );

  gw_seq_write u_write (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .plans(plans),
      .write_go(write_go),
      .squash(squash),
      .slot_push(slot_push),
      .slot_plan(slot_plan),
      .slot_group(slot_group),
      .slot_row_end(slot_row_end),
      .slot_rows(slot_rows),
      .slot_base(slot_base),
      .slot_chans(slot_chans),
      .slot_words(slot_words),
      .slot_group_addr(slot_group_addr),
      .slot_row_addr(slot_row_addr),
      .slot_layer_last(slot_layer_last),
      .slot_room(slot_room),
      .row_done(post_ctl.row_done),
      .wr_valid(wr_req.valid),
      .wr_ready(wr_req.ready),
      .wr_req(wr_req.req),
      .wr_across(wr_req.across),
      .src_done(wr_req.src_done),
      .wr_done(wr_req.done),
      .wr_done_err(wr_req.done_err),
      .obuf_free_valid(obuf_free_valid),
      .obuf_free_words(obuf_free_words),
      .layer_complete(layer_complete),
      .layer_complete_plan(layer_complete_plan),
      .write_error(write_error),
      .write_error_layer(write_error_layer),
      .chain_group(chain_group),
      .wm_layer(wm_layer),
      .wm_valid(wm_valid),
      .wm_rows(wm_rows)
  );

  assign quiet = (seg_inflight == '0) && !seg.valid && !rd_req.valid && !wr_req.valid;

  gw_seq_track u_track (
      .clk(clk),
      .rst_n(rst_n),
      .cycle(desc.cycle),
      .pop(pop),
      .pop_cancel(pop_cancel),
      .pop_layer(pop_layer),
      .next_layer(next_layer),
      .desc_valid(desc.desc_valid),
      .alloc(alloc),
      .plan_busy(plan_busy),
      .pop_enable(pop_enable),
      .take(take),
      .release_valid(release_valid),
      .release_plan(release_plan),
      .layer_complete(layer_complete),
      .layer_complete_plan(layer_complete_plan),
      .beat_valid(beat.valid),
      .beat_layer(beat.tag.layer),
      .sat_valid(post_ctl.sat_valid),
      .sat_layer(post_ctl.sat_layer),
      .sat_count(post_ctl.sat_count),
      .abort(desc.abort_req),
      .dma_err_valid(dma_ctl.err_valid),
      .dma_err_layer(dma_ctl.err_layer),
      .dma_err_resp(dma_ctl.err_resp),
      .dma_err_addr(dma_ctl.err_addr),
      .wgt_err_valid(wgt_ctl.block_loaded && wgt_ctl.block_bad),
      .wgt_err_layer(wgt_ctl.block_layer),
      .param_err_valid(param_error),
      .param_err_layer(post_ctl.pslot_layer),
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
  assign seg.flush = flush;
  assign wgt_ctl.flush = flush;
  assign post_ctl.flush = flush;

endmodule
