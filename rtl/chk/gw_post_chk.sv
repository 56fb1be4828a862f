module gw_post_chk
  import gw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic fill_valid,
    input logic fill_ready,
    input logic [STORE_AW-1:0] fill_addr,
    input logic fill_req_end,
    input logic [LAYER_W-1:0] fill_layer,

    input logic acc_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the fields under check are read
    input beat_tag_t acc_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic retire_valid,
    input logic [PSLOT_W-1:0] retire_pslot,

    input logic req_valid,
    input logic req_ready,
    input logic rsp_valid,
    input logic post_read,
    input logic post_write,

    input logic pslot_loaded,
    input logic pslot_released,
    input logic row_done,
    input logic sat_valid,
    input logic [OUT_CH_W-1:0] sat_count
);

  localparam int GROUP_AW = $clog2(PARAM_GROUP_WORDS);
  localparam int SLOT_WORDS = PSLOTS * PARAM_GROUP_WORDS;
  localparam int RSP_LATENCY = 2;
  localparam int SAT_LATENCY = 7;
  localparam int INFLIGHT_W = 4;

  default clocking cb @(posedge clk);
  endclocking
  // $past reaches back a full pipeline, so history counts only once that much has passed since reset
  logic [SAT_LATENCY:0] settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= '0;
    end else begin
      settled <= {settled[SAT_LATENCY-1:0], 1'b1};
    end
  end

  default disable iff (!rst_n || flush || !settled[SAT_LATENCY]);

  logic fill_take;
  logic [GROUP_AW-1:0] fill_word;
  logic [PSLOT_W-1:0] fill_slot;
  logic [GROUP_AW-1:0] next_word;
  logic [PSLOT_W-1:0] group_slot;

  assign fill_take = fill_valid && fill_ready;
  assign fill_word = fill_addr[GROUP_AW-1:0];
  assign fill_slot = fill_addr[GROUP_AW+:PSLOT_W];

  // fill handshake
  assert property (fill_valid && !fill_ready |=> fill_valid && $stable(
      fill_addr
  ) && $stable(
      fill_req_end
  ) && $stable(
      fill_layer
  ));

  // groups arrive whole, one slot at a time
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      next_word  <= '0;
      group_slot <= '0;
    end else if (fill_take) begin
      next_word  <= fill_req_end ? '0 : fill_word + 1'b1;
      group_slot <= fill_slot;
    end
  end

  assert property (fill_take |-> 32'(fill_addr) < SLOT_WORDS);
  assert property (fill_take |-> fill_word == next_word);
  assert property (fill_take |-> fill_req_end == (fill_word == GROUP_AW'(PARAM_GROUP_WORDS - 1)));
  assert property (fill_take && (fill_word != '0) |-> fill_slot == group_slot);
  assert property (pslot_loaded == $past(fill_take && fill_req_end));

  // a slot is refilled only when no beat of it is in flight
  logic [PSLOTS-1:0][INFLIGHT_W-1:0] inflight;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      inflight <= '0;
    end else begin
      for (int p = 0; p < PSLOTS; p++) begin
        inflight[p] <= inflight[p] + INFLIGHT_W'(acc_valid && (acc_tag.pslot == PSLOT_W'(p)))
            - INFLIGHT_W'(retire_valid && (retire_pslot == PSLOT_W'(p)));
      end
    end
  end

  assert property (fill_take |-> inflight[fill_slot] == '0
                   && !(acc_valid && (acc_tag.pslot == fill_slot)));

  // pool pairs and rows
  logic prev_valid;
  logic prev_pool;
  logic prev_row_end;
  logic [MAP_W-1:0] prev_col;
  logic [OBUF_LAW-1:0] prev_addr;
  logic [OBUF_LAW-1:0] even_row_addr;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      prev_valid    <= 1'b0;
      prev_pool     <= 1'b0;
      prev_row_end  <= 1'b0;
      prev_col      <= '0;
      prev_addr     <= '0;
      even_row_addr <= '0;
    end else if (acc_valid) begin
      prev_valid   <= 1'b1;
      prev_pool    <= acc_tag.pool;
      prev_row_end <= acc_tag.row_end;
      prev_col     <= acc_tag.out_col;
      prev_addr    <= acc_tag.out_addr;
      if (acc_tag.pool && !acc_tag.pool_row_odd) begin
        even_row_addr <= acc_tag.out_addr;
      end
    end
  end

  assert property (acc_valid && acc_tag.pool && acc_tag.out_col[0] |-> prev_valid && prev_pool
                   && (prev_col == acc_tag.out_col - 1'b1) && (prev_addr == acc_tag.out_addr)
                   && !prev_row_end);
  assert property (acc_valid && acc_tag.pool && acc_tag.row_end |-> acc_tag.out_col[0]);
  assert property (acc_valid && acc_tag.pool && acc_tag.pool_row_odd
                   |-> acc_tag.out_addr == even_row_addr);

  // output buffer port
  assert property (!(post_read && post_write));
  assert property (req_valid && req_ready |-> !post_read && !post_write);
  assert property (rsp_valid == $past(req_valid && req_ready, RSP_LATENCY));

  // saturation, except for beats that a flush dropped
  logic [SAT_LATENCY-1:0] flushed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushed <= '0;
    end else begin
      flushed <= {flushed[SAT_LATENCY-2:0], flush};
    end
  end

  assert property (flushed == '0 |-> sat_valid == $past(acc_valid, SAT_LATENCY));
  assert property (sat_valid |-> sat_count <= $past(acc_tag.out_chans, SAT_LATENCY));

  // quiet in reset once its first edge has passed, and nothing from a flushed beat
  // starts known at time zero because the first edge has no earlier reset to refer to
  logic reset_held = 1'b0;

  always_ff @(posedge clk) begin
    reset_held <= !rst_n;
  end

  assert property (disable iff (1'b0) !rst_n && reset_held |-> !sat_valid && !pslot_released
                   && !row_done && !pslot_loaded && !rsp_valid);
  assert property (disable iff (!rst_n) flushed[0] |-> !sat_valid && !pslot_released && !row_done);

endmodule

bind gw_post gw_post_chk u_gw_post_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(ctl.flush),
    .fill_valid(fill.valid),
    .fill_ready(fill.ready),
    .fill_addr(fill.addr),
    .fill_req_end(fill.req_end),
    .fill_layer(fill.layer),
    .acc_valid(acc.valid),
    .acc_tag(acc.tag),
    .retire_valid(stage_valid[STAGE_OUT]),
    .retire_pslot(stage_tag[STAGE_OUT].pslot),
    .req_valid(obuf.req_valid),
    .req_ready(obuf.req_ready),
    .rsp_valid(obuf.rsp_valid),
    .post_read(u_obuf.post_read),
    .post_write(u_obuf.wr_valid),
    .pslot_loaded(ctl.pslot_loaded),
    .pslot_released(ctl.pslot_released),
    .row_done(ctl.row_done),
    .sat_valid(ctl.sat_valid),
    .sat_count(ctl.sat_count)
);
