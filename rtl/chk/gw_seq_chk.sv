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
    input logic [COUNT_W-1:0] tile_seq
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // requests and segments hold until taken
  assert property (rd_valid && !rd_ready |=> rd_valid && $stable(rd_req));
  assert property (wr_valid && !wr_ready |=> wr_valid && $stable(wr_req));
  assert property (seg_valid && !seg_ready |=> seg_valid && $stable(seg));

  // descriptors arrive with consecutive layer numbers
  assert property (desc_valid && desc_ready |-> desc_layer == next_layer);

  // ring and credit bounds
  assert property (32'(act_used) <= ACT_WORDS);
  assert property (32'(obuf_used) <= OBUF_BANK_WORDS);
  assert property (32'(blocks_ahead) <= BLOCKS_AHEAD);
  assert property (32'(params_ahead) <= PSLOTS);
  assert property (32'(seg_inflight) <= SEG_INFLIGHT);
  assert property (32'(slots_held) <= OUT_SLOTS);

  // compute never runs ahead of the tiles that have started to arrive
  assert property (count_ge(tiles_ready, tile_seq));

  // squash only grows while draining
  assert property (draining |=> (($past(squash) & ~squash) == '0));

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
    .tile_seq(u_compute.tile_seq)
);
