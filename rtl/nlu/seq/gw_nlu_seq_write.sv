module gw_nlu_seq_write
  import gw_pkg::*;
  import gw_nlu_pkg::*;
  import gw_nlu_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [QUEUE_DEPTH-1:0] squash,
    input logic [NLU_PLANS-1:0] write_go,

    // slot reservation by the walker
    output logic slot_free,
    output logic [OSLOT_W-1:0] slot_next,
    input logic slot_take,
    input wr_req_t slot_write,

    // retired commands that own a slot
    input logic retire_take,
    /* verilator lint_off UNUSEDSIGNAL */
    input pending_t retire_entry,
    /* verilator lint_on UNUSEDSIGNAL */

    // write requests
    output logic wr_valid,
    input logic wr_ready,
    output wr_req_t wr_req,
    output logic wr_across,
    input logic wr_src_done,
    input logic wr_done,
    input logic wr_done_err,

    // acknowledgements
    output logic write_done,
    output logic [NLU_PLAN_W-1:0] write_done_plan,
    output logic write_error,
    output logic [LAYER_W-1:0] write_error_layer,
    output logic [OSLOTS-1:0] slot_busy,
    output logic idle
);

  localparam int SRC_BANK_W = OBUF_AW - OBUF_LAW;

  wr_req_t [OSLOTS-1:0] slot_info;

  logic ready_push;
  /* verilator lint_off UNUSEDSIGNAL */
  logic ready_room;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ready_valid;
  logic ready_pop;
  logic [OSLOT_W-1:0] ready_slot;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(OSLOTS+1)-1:0] ready_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wr_req_t head;
  logic [NLU_PLAN_W-1:0] head_plan;
  logic head_drop;
  logic head_load;

  logic handshake;
  logic [OSLOT_W-1:0] wr_slot;
  logic src_valid;
  logic [OSLOT_W-1:0] src_slot;
  logic src_room;
  logic [$clog2(OSLOTS+1)-1:0] src_count;
  logic done_valid;
  logic done_room;
  logic [LAYER_W-1:0] done_layer;
  logic [$clog2(WDONE_DEPTH+1)-1:0] done_count;

  // lowest free slot
  always_comb begin
    slot_free = 1'b0;
    slot_next = '0;
    for (int s = OSLOTS - 1; s >= 0; s--) begin
      if (!slot_busy[s]) begin
        slot_free = 1'b1;
        slot_next = OSLOT_W'(s);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (slot_take) begin
      slot_info[slot_next] <= slot_write;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      slot_busy <= '0;
    end else begin
      if (src_valid && wr_src_done) begin
        slot_busy[src_slot] <= 1'b0;
      end
      if (slot_take) begin
        slot_busy[slot_next] <= 1'b1;
      end
    end
  end

  // retired slots in retirement order
  assign ready_push = retire_take && retire_entry.has_write;

  gw_fifo #(
      .WIDTH(OSLOT_W),
      .DEPTH(OSLOTS)
  ) u_ready_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(ready_push),
      .in_ready(ready_room),
      .in_data(retire_entry.oslot),
      .out_valid(ready_valid),
      .out_ready(ready_pop),
      .out_data(ready_slot),
      .count(ready_count)
  );

  // a squashed descriptor's writes are dropped, its slots come back at the flush
  assign head = slot_info[ready_slot];
  assign head_plan = head.layer[NLU_PLAN_W-1:0];
  assign head_drop = ready_valid && !wr_valid && squash[head.layer];
  assign head_load = ready_valid && !wr_valid && !squash[head.layer] && write_go[head_plan]
      && src_room && done_room;
  assign ready_pop = head_drop || head_load;
  assign handshake = wr_valid && wr_ready;
  assign wr_across = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_valid <= 1'b0;
      wr_req   <= '0;
      wr_slot  <= '0;
    end else begin
      if (handshake) begin
        wr_valid <= 1'b0;
      end
      if (head_load) begin
        wr_valid <= 1'b1;
        wr_req <= head;
        wr_req.src <= {SRC_BANK_W'(ready_slot), OBUF_LAW'(0)};
        wr_slot <= ready_slot;
      end
    end
  end

  // slots in request order until read out
  gw_fifo #(
      .WIDTH(OSLOT_W),
      .DEPTH(OSLOTS)
  ) u_src_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(handshake),
      .in_ready(src_room),
      .in_data(wr_slot),
      .out_valid(src_valid),
      .out_ready(wr_src_done),
      .out_data(src_slot),
      .count(src_count)
  );

  // layers in request order until acknowledged
  gw_fifo #(
      .WIDTH(LAYER_W),
      .DEPTH(WDONE_DEPTH)
  ) u_done_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(handshake),
      .in_ready(done_room),
      .in_data(wr_req.layer),
      .out_valid(done_valid),
      .out_ready(wr_done),
      .out_data(done_layer),
      .count(done_count)
  );

  assign write_done = wr_done && done_valid;
  assign write_done_plan = done_layer[NLU_PLAN_W-1:0];
  assign write_error = write_done && wr_done_err;
  assign write_error_layer = done_layer;
  assign idle = !wr_valid && (src_count == '0) && (done_count == '0);

endmodule
