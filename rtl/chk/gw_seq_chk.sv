module gw_seq_chk
  import gw_pkg::*;
  import gw_seq_pkg::*;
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
    input logic wr_valid,
    input logic wr_ready,
    input wr_req_t wr_req,
    input logic wr_across,
    input logic seg_valid,
    input logic seg_ready,
    input seg_t seg,

    // records and drain
    input logic done_valid,
    input logic [LAYER_W-1:0] done_layer,
    input logic draining,
    input logic [QUEUE_DEPTH-1:0] squash,

    // resource counters
    input logic [ACT_AW:0] act_used,
    input logic [OBUF_LAW:0] obuf_used,
    input logic [COUNT_W-1:0] blocks_ahead,
    input logic [COUNT_W-1:0] params_ahead,
    input logic [SEG_COUNT_W-1:0] seg_inflight,
    input logic [OUT_SLOT_W:0] slots_held,
    input logic [COUNT_W-1:0] tiles_ready,
    input logic [COUNT_W-1:0] tile_seq,

    // fifos pushed without a look at in_ready
    input logic inflight_push,
    input logic inflight_ready,
    input logic milestone_push,
    input logic milestone_ready,

    // layer hazards
    input logic [PLANS-1:0] alloc,
    input logic [PLANS-1:0] planned,
    input plan_t [PLANS-1:0] plans,
    input logic alloc_valid,
    input logic [PLAN_W-1:0] alloc_plan,
    input logic [PLANS-1:0][PLANS-1:0] read_wait,
    input slice_t [PLANS-1:0][PLANS-1:0] slices,
    input logic check,
    input logic compare_done,
    input logic [PLAN_W-1:0] hazard_index,

    // watermark gate of the act walker
    input logic [LAYER_W-1:0] act_layer,
    input logic act_load,
    input logic gate_live,
    input logic [PLAN_W-1:0] gate_plan,
    input logic [LAYER_W-1:0] gate_layer,
    input logic wm_valid,
    input logic [LAYER_W-1:0] wm_layer,
    input logic [MAP_W-1:0] wm_rows,
    input logic [MAP_W:0] run_need,

    // write walker
    input logic src_done,
    input logic wr_done,
    input logic src_mark_valid,
    input logic done_mark_valid,
    input logic marks_ready,
    input logic piece_form,
    input logic [SLOT_ROWS_W-1:0] piece_rows,
    input logic [OBUF_LAW+1:0] rows_ready,
    input logic [SLOT_ROWS_W-1:0] steps_left,
    input logic marks_empty,
    input logic piece_issuing
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // requests and segments hold until taken
  assert property (rd_valid && !rd_ready |=> rd_valid && $stable(rd_req));
  assert property (wr_valid && !wr_ready |=> wr_valid && $stable(wr_req) && $stable(wr_across));
  assert property (seg_valid && !seg_ready |=> seg_valid && $stable(seg));

  // rows of a read request land on distinct store words
  assert property (rd_valid |-> rd_req.rows != '0
                   && (rd_req.rows == ROWS_W'(1) || rd_req.store_step != '0));

  // descriptors arrive with consecutive layer numbers
  assert property (desc_valid && desc_ready |-> desc_layer == next_layer);

  // ring and credit bounds
  assert property (32'(act_used) <= ACT_WORDS);
  assert property (32'(obuf_used) <= OBUF_BANK_WORDS);
  assert property (32'(blocks_ahead) <= BLOCKS_AHEAD);
  assert property (32'(params_ahead) <= PSLOTS);
  assert property (32'(seg_inflight) <= SEG_INFLIGHT);
  assert property (32'(slots_held) <= OUT_SLOTS);

  // A push without room is dropped by gw_fifo and never reaches its checker. Room is reserved
  // before the push, by the segment count in compute, and for the milestones in A_RUN and in
  // the issue of a row-wise request that marks its row.
  assert property (inflight_push |-> inflight_ready);
  assert property (milestone_push |-> milestone_ready);

  // compute never runs ahead of the tiles that have started to arrive
  assert property (count_ge(tiles_ready, tile_seq));

  // squash only grows while draining
  assert property (draining |=> (($past(squash) & ~squash) == '0));

  // every request pulse finds its mark, and a mark always has room
  assert property (src_done |-> src_mark_valid);
  assert property (wr_done |-> done_mark_valid);
  assert property (wr_valid && wr_ready |-> marks_ready);

  // a piece takes only written rows, and only with the cursor at its first row
  assert property (piece_form |-> piece_rows != '0 && (OBUF_LAW + 2)'(piece_rows) <= rows_ready);
  assert property (piece_form |-> steps_left == '0);
  assert property (32'(rows_ready) <= OBUF_BANK_WORDS);

  // the drain ends only once every request has given both pulses, so a flush finds no mark
  assert property (disable iff (!rst_n) flush |-> marks_empty && !piece_issuing && !wr_valid);

  // a request across channels is one contiguous range over at most every bank
  assert property (wr_valid && wr_across |-> wr_req.pitch == ADDR_W'(wr_req.row_bytes)
                   && 32'(wr_req.rows) <= OBUF_BANKS);

  // one record per layer, in push order
  logic [LAYER_W-1:0] record_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_next <= '0;
    end else if (done_valid) begin
      record_next <= done_layer + 1'b1;
    end
  end

  assert property (done_valid |-> done_layer == record_next);

  // an older layer is compared without interruption
  assert property (check && !compare_done |=> hazard_index == $past(hazard_index));

  // slice entries join two allocated layers, the producer older and not also waited on
  for (genvar i = 0; i < PLANS; i++) begin : g_reader
    for (genvar p = 0; p < PLANS; p++) begin : g_producer
      logic [LAYER_W-1:0] age;
      logic signed [OFFSET_W:0] offset;
      logic signed [OFFSET_W:0] lo_group;
      logic signed [OFFSET_W:0] hi_group;
      logic signed [OFFSET_W:0] first_group;
      logic signed [OFFSET_W:0] last_group;
      logic signed [OFFSET_W:0] groups;

      assign age = plans[i].layer - plans[p].layer;
      assign offset = {slices[i][p].offset[OFFSET_W-1], slices[i][p].offset};
      assign lo_group = (OFFSET_W + 1)'(slices[i][p].lo >> GROUP_SHIFT);
      assign hi_group = (OFFSET_W + 1)'((slices[i][p].hi - 1'b1) >> GROUP_SHIFT);
      assign first_group = lo_group + offset;
      assign last_group = hi_group + offset;
      assign groups = (OFFSET_W + 1)'(plans[p].groups);

      assert property (slices[i][p].on |-> alloc[i] && alloc[p] && i != p);
      assert property (slices[i][p].on |-> !read_wait[i][p]);
      assert property (slices[i][p].on && planned[i] && planned[p] |->
          age != '0 && 32'(age) < PLANS);
      assert property (slices[i][p].on && planned[i] && planned[p] |->
          slices[i][p].lo < slices[i][p].hi && slices[i][p].hi <= plans[i].in_channels
          && first_group >= 0 && last_group < groups);
      assert property (alloc_valid && 32'(alloc_plan) == p |-> !slices[i][p].on);
    end
  end

  // a gating lookup names an older allocated layer, and a gated line waits for its rows
  logic [LAYER_W-1:0] gate_age;

  assign gate_age = act_layer - gate_layer;

  assert property (gate_live |-> alloc[gate_plan] && gate_age != '0 && 32'(gate_age) < PLANS);
  assert property (act_load && gate_live |->
      wm_valid && wm_layer == gate_layer && (MAP_W + 1)'(wm_rows) >= run_need);

endmodule

bind gw_seq gw_seq_chk u_gw_seq_chk (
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
    .wr_valid(wr_req.valid),
    .wr_ready(wr_req.ready),
    .wr_req(wr_req.req),
    .wr_across(wr_req.across),
    .seg_valid(seg.valid),
    .seg_ready(seg.ready),
    .seg(seg.seg),
    .done_valid(desc.done_valid),
    .done_layer(desc.done.layer),
    .draining(desc.draining),
    .squash(squash),
    .act_used(u_act.used),
    .obuf_used(u_compute.obuf_used),
    .blocks_ahead(u_fetch.w_ahead),
    .params_ahead(u_fetch.p_ahead),
    .seg_inflight(seg_inflight),
    .slots_held(u_write.push_ptr - u_write.retire_ptr),
    .tiles_ready(tiles_ready),
    .tile_seq(u_compute.tile_seq),
    .inflight_push(u_compute.handshake),
    .inflight_ready(u_compute.side_ready),
    .milestone_push(u_act.ms_push),
    .milestone_ready(u_act.ms_ready),
    .alloc(alloc),
    .planned(planned),
    .plans(plans),
    .alloc_valid(alloc_valid),
    .alloc_plan(alloc_plan),
    .read_wait(u_hazard.read_wait),
    .slices(slices),
    .check(check),
    .compare_done(u_hazard.compare_done),
    .hazard_index(u_hazard.hazard_index),
    .act_layer(u_act.cur),
    .act_load(u_act.load),
    .gate_live(u_act.gate_live),
    .gate_plan(u_act.gate_plan),
    .gate_layer(u_act.gate_layer),
    .wm_valid(wm_valid),
    .wm_layer(wm_layer),
    .wm_rows(wm_rows),
    .run_need(u_act.run_need),

    .src_done(wr_req.src_done),
    .wr_done(wr_req.done),
    .src_mark_valid(u_write.src_mark_valid),
    .done_mark_valid(u_write.done_mark_valid),
    .marks_ready(u_write.src_mark_ready && u_write.done_mark_ready),
    .piece_form(u_write.form),
    .piece_rows(u_write.take_rows),
    .rows_ready(u_write.rows_ready),
    .steps_left(u_write.steps_left),
    .marks_empty(u_write.src_mark_count == '0 && u_write.done_mark_count == '0),
    .piece_issuing(u_write.issuing)
);
