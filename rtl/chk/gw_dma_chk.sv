module gw_dma_chk
  import gw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [ADDR_W-1:0] awaddr,
    input logic [AXI_LEN_W-1:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic [3:0] awcache,
    input logic awvalid,
    input logic awready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic [AXI_STRB_W-1:0] wstrb,
    input logic wlast,
    input logic wvalid,
    input logic wready,
    input logic bvalid,
    input logic bready,
    input logic [ADDR_W-1:0] araddr,
    input logic [AXI_LEN_W-1:0] arlen,
    input logic [2:0] arsize,
    input logic [1:0] arburst,
    input logic [3:0] arcache,
    input logic arvalid,
    input logic arready,
    input logic rvalid,
    input logic rready,
    input logic rlast,

    input logic [2:0] fill_valid,
    input logic [2:0] fill_ready,
    input logic [2:0][STORE_AW-1:0] fill_addr,
    input logic [2:0][WORD_W-1:0] fill_data,
    input logic [2:0][2:0] fill_flags,
    input logic [2:0][LAYER_W-1:0] fill_layer,

    input logic rd_req_valid,
    input logic [ROW_BYTES_W-1:0] rd_req_row_bytes,
    input logic [ROWS_W-1:0] rd_req_rows,
    input logic wr_req_valid,
    input logic [ROW_BYTES_W-1:0] wr_req_row_bytes,
    input logic [ROWS_W-1:0] wr_req_rows,
    input logic wr_req_across,
    input logic [OBUF_AW-OBUF_LAW-1:0] wr_req_bank,

    input logic obuf_req_valid,
    input logic obuf_req_ready,
    input logic [OBUF_AW-1:0] obuf_req_addr,

    input logic word_push,
    input logic word_ready,

    input logic rd_burst_stuck,
    input logic wr_range_empty
);

  localparam int PAGE_BEAT_W = $clog2(PAGE_BYTES / AXI_STRB_W);
  localparam int LANE_W = $clog2(AXI_STRB_W);
  localparam int RD_COUNT_W = $clog2(RD_OUTSTANDING + 2);
  localparam int WR_COUNT_W = $clog2(WR_OUTSTANDING + 2);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // quiet in reset
  assert property (@(posedge clk) !rst_n |-> !arvalid && !awvalid && !wvalid && !rready && !bready);

  // held until accepted
  assert property (arvalid && !arready |=> arvalid && $stable(araddr) && $stable(arlen));
  assert property (awvalid && !awready |=> awvalid && $stable(awaddr) && $stable(awlen));
  assert property (wvalid && !wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ) && $stable(
      wlast
  ));

  // burst shape
  assert property (arvalid |-> araddr[LANE_W-1:0] == '0);
  assert property (awvalid |-> awaddr[LANE_W-1:0] == '0);
  assert property (arvalid |-> 32'(arlen) < RD_BURST_BEATS);
  assert property (awvalid |-> 32'(awlen) < WR_BURST_BEATS);
  assert property (arvalid |-> 32'(araddr[LANE_W+:PAGE_BEAT_W]) + 32'(arlen) < PAGE_BYTES / AXI_STRB_W);
  assert property (awvalid |-> 32'(awaddr[LANE_W+:PAGE_BEAT_W]) + 32'(awlen) < PAGE_BYTES / AXI_STRB_W);
  assert property (arvalid |-> arsize == 3'(LANE_W) && arburst == 2'b01 && arcache == 4'b0011);
  assert property (awvalid |-> awsize == 3'(LANE_W) && awburst == 2'b01 && awcache == 4'b0011);

  // outstanding bursts
  logic [RD_COUNT_W-1:0] reads;
  logic [WR_COUNT_W-1:0] writes;
  logic ar_take;
  logic aw_take;
  logic w_take;
  logic r_end;
  logic b_take;

  assign ar_take = arvalid && arready;
  assign aw_take = awvalid && awready;
  assign w_take  = wvalid && wready;
  assign r_end   = rvalid && rready && rlast;
  assign b_take  = bvalid && bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads  <= '0;
      writes <= '0;
    end else begin
      reads  <= reads + RD_COUNT_W'(ar_take) - RD_COUNT_W'(r_end);
      writes <= writes + WR_COUNT_W'(aw_take) - WR_COUNT_W'(b_take);
    end
  end

  assert property (32'(reads) <= RD_OUTSTANDING);
  assert property (32'(writes) <= WR_OUTSTANDING);
  assert property (rvalid && rready |-> reads != '0);
  assert property (bvalid && bready |-> writes != '0);

  // W bursts matched to AWs in order, whichever handshake comes first
  localparam int LEN_SLOTS = 16;
  localparam int SLOT_W = $clog2(LEN_SLOTS);

  logic [LEN_SLOTS-1:0][AXI_LEN_W-1:0] lens;
  logic [SLOT_W-1:0] aw_slot;
  logic [SLOT_W-1:0] w_slot;
  logic [AXI_LEN_W-1:0] beat;
  logic aw_open;
  logic w_ahead;
  logic [AXI_LEN_W-1:0] w_len;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_slot <= '0;
      w_slot <= '0;
      beat <= '0;
    end else begin
      if (aw_take) begin
        aw_slot <= aw_slot + 1'b1;
      end
      if (w_take) begin
        beat <= wlast ? '0 : beat + 1'b1;
        if (wlast) begin
          w_slot <= w_slot + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      lens[aw_slot] <= awlen;
    end
  end

  // w_slot one past aw_slot is a W burst ended ahead of its AW
  assign aw_open = (aw_slot != w_slot) && !w_ahead;
  assign w_ahead = (w_slot == SLOT_W'(aw_slot + 1'b1));
  assign w_len   = aw_open ? lens[w_slot] : awlen;

  assert property (w_slot != SLOT_W'(aw_slot + 2'd2));
  assert property (wvalid |-> aw_open || (aw_slot == w_slot) && awvalid);
  assert property (w_ahead |-> awvalid);
  assert property (wvalid |-> wlast == (beat == w_len));

  // requests move at least one byte
  assert property (rd_req_valid |-> rd_req_row_bytes != '0 && rd_req_rows != '0);
  assert property (wr_req_valid |-> wr_req_row_bytes != '0 && wr_req_rows != '0);

  // a request across banks stays within the last bank
  assert property (wr_req_valid && wr_req_across
                   |-> 32'(wr_req_bank) + 32'(wr_req_rows) <= OBUF_BANKS);

  // every request keeps a beat to finish on, and every write range holds a beat
  assert property (!rd_burst_stuck);
  assert property (!wr_range_empty);

  // fill and buffer read handshakes
  for (genvar c = 0; c < 3; c++) begin : g_fill
    assert property (fill_valid[c] && !fill_ready[c] |=> fill_valid[c] && $stable(
        fill_addr[c]
    ) && $stable(
        fill_data[c]
    ) && $stable(
        fill_flags[c]
    ) && $stable(
        fill_layer[c]
    ));
  end
  assert property (obuf_req_valid && !obuf_req_ready |=> obuf_req_valid && $stable(obuf_req_addr));

  // Returned buffer words are pushed without a look at in_ready, and gw_fifo drops a push that
  // finds no room. A read issues only while its tag and the words held fit in the fifo.
  assert property (word_push |-> word_ready);

endmodule

bind gw_dma gw_dma_chk u_gw_dma_chk (
    .clk(clk),
    .rst_n(rst_n),
    .awaddr(axi.awaddr),
    .awlen(axi.awlen),
    .awsize(axi.awsize),
    .awburst(axi.awburst),
    .awcache(axi.awcache),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .wdata(axi.wdata),
    .wstrb(axi.wstrb),
    .wlast(axi.wlast),
    .wvalid(axi.wvalid),
    .wready(axi.wready),
    .bvalid(axi.bvalid),
    .bready(axi.bready),
    .araddr(axi.araddr),
    .arlen(axi.arlen),
    .arsize(axi.arsize),
    .arburst(axi.arburst),
    .arcache(axi.arcache),
    .arvalid(axi.arvalid),
    .arready(axi.arready),
    .rvalid(axi.rvalid),
    .rready(axi.rready),
    .rlast(axi.rlast),
    .fill_valid({fill_param.valid, fill_wgt.valid, fill_act.valid}),
    .fill_ready({fill_param.ready, fill_wgt.ready, fill_act.ready}),
    .fill_addr({fill_param.addr, fill_wgt.addr, fill_act.addr}),
    .fill_data({fill_param.data, fill_wgt.data, fill_act.data}),
    .fill_flags({
      {fill_param.line_end, fill_param.req_end, fill_param.err},
      {fill_wgt.line_end, fill_wgt.req_end, fill_wgt.err},
      {fill_act.line_end, fill_act.req_end, fill_act.err}
    }),
    .fill_layer({fill_param.layer, fill_wgt.layer, fill_act.layer}),
    .rd_req_valid(rd_req.valid),
    .rd_req_row_bytes(rd_req.req.row_bytes),
    .rd_req_rows(rd_req.req.rows),
    .wr_req_valid(wr_req.valid),
    .wr_req_row_bytes(wr_req.req.row_bytes),
    .wr_req_rows(wr_req.req.rows),
    .wr_req_across(wr_req.across),
    .wr_req_bank(wr_req.req.src[gw_pkg::OBUF_AW-1:gw_pkg::OBUF_LAW]),
    .obuf_req_valid(obuf.req_valid),
    .obuf_req_ready(obuf.req_ready),
    .obuf_req_addr(obuf.req_addr),
    .word_push(u_wr.u_src.u_word_fifo.in_valid),
    .word_ready(u_wr.u_src.u_word_fifo.in_ready),
    .rd_burst_stuck(u_rd.u_burst.active && (u_rd.u_burst.rows_left == '0)
        && (u_rd.u_burst.beats_left == '0)),
    .wr_range_empty(u_wr.range_valid && !u_wr.range.marker && (u_wr.range.beats == '0))
);
