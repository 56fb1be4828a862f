module gw_wgt_chk
  import gw_pkg::*;
#(
    parameter int BLOCK_SLOTS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic fill_valid,
    input logic fill_ready,
    input logic [STORE_AW-1:0] fill_addr,
    input logic [WORD_W-1:0] fill_data,
    input logic fill_req_end,
    input logic [LAYER_W-1:0] fill_layer,
    input logic fill_accept,
    input logic copy_read,
    input logic block_push,
    input logic block_in_ready,
    input logic block_pop,
    input logic block_out_valid,
    input logic [$clog2(BLOCK_SLOTS+1)-1:0] block_count,
    input logic [1:0] pending,
    input logic first_beat,
    input logic load_valid,
    input logic load_set,
    input logic load_first,
    input logic load_last,
    input logic mult_valid,
    input logic mult_wset,
    input logic block_loaded,
    input logic block_bad,
    input logic [LAYER_W-1:0] block_layer
);

  localparam int COUNT_W = 16;

  logic [1:0] filling;
  logic [COUNT_W-1:0] filled_blocks;
  logic [COUNT_W-1:0] loaded_blocks;
  logic layer_seen;
  logic [LAYER_W-1:0] last_layer;

  // sets part-way through a copy
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      filling <= '0;
    end else if (load_valid && load_first) begin
      filling[load_set] <= 1'b1;
    end else if (load_valid && load_last) begin
      filling[load_set] <= 1'b0;
    end
  end

  // blocks in and out, and the layer of the last block loaded
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      filled_blocks <= '0;
      loaded_blocks <= '0;
      layer_seen <= 1'b0;
      last_layer <= '0;
    end else begin
      if (block_push) begin
        filled_blocks <= filled_blocks + 1'b1;
      end
      if (block_loaded) begin
        loaded_blocks <= loaded_blocks + 1'b1;
        layer_seen <= 1'b1;
        last_layer <= block_layer;
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // fill handshake
  assert property (fill_valid && !fill_ready |=> fill_valid);
  assert property (fill_valid && !fill_ready |=> $stable(fill_addr) && $stable(fill_data));
  assert property (fill_valid && !fill_ready |=> $stable(fill_req_end) && $stable(fill_layer));

  // one ring access per cycle
  assert property (!(fill_accept && copy_read));

  // block FIFO bounds
  assert property (32'(block_count) <= BLOCK_SLOTS);
  assert property (block_push |-> block_in_ready);
  assert property (block_pop |-> block_out_valid);

  // a first beat belongs to a block that has been copied
  assert property (pending <= 2'd2);
  assert property (first_beat |-> pending != '0);

  // no beat reads a set that is part-way through a copy
  assert property (mult_valid |-> !filling[mult_wset]);

  // blocks load in fill order, a layer at a time
  assert property (block_loaded |-> loaded_blocks != filled_blocks);
  assert property (block_loaded && layer_seen |->
      block_layer == last_layer || block_layer == last_layer + 1'b1);

  // block status changes only with its pulse
  assert property (!block_loaded && $past(rst_n && !flush) |-> $stable(block_bad));
  assert property (!block_loaded && $past(rst_n && !flush) |-> $stable(block_layer));

endmodule

bind gw_wgt gw_wgt_chk #(
    .BLOCK_SLOTS(BLOCK_SLOTS)
) u_gw_wgt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(ctl.flush),
    .fill_valid(fill.valid),
    .fill_ready(fill.ready),
    .fill_addr(fill.addr),
    .fill_data(fill.data),
    .fill_req_end(fill.req_end),
    .fill_layer(fill.layer),
    .fill_accept(fill_accept),
    .copy_read(copy_read),
    .block_push(block_push),
    .block_in_ready(block_in_ready),
    .block_pop(block_pop),
    .block_out_valid(block_out_valid),
    .block_count(block_count),
    .pending(pending),
    .first_beat(first_beat),
    .load_valid(load_valid),
    .load_set(load_set),
    .load_first(load_word[0]),
    .load_last(load_last),
    .mult_valid(mult.valid),
    .mult_wset(mult.tag.wset),
    .block_loaded(ctl.block_loaded),
    .block_bad(ctl.block_bad),
    .block_layer(ctl.block_layer)
);
