module gw_nlu_eval_chk
  import gw_pkg::*;
  import gw_nlu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic req_valid,
    input logic req_ready,
    input nlu_table_req_t req,
    input logic done,

    input logic twrite_valid,
    input logic [TSET_W-1:0] twrite_tset,
    input logic [TABLE_IDX_W-1:0] twrite_index,
    input logic [TABLE_SETS-1:0] set_ready,

    input logic sum_valid,
    input logic sum_ready,
    input logic sum_set,
    input logic [SLOT_W-1:0] sum_slot,
    input logic sum_last,
    input logic [SUM_W-1:0] sum,

    input logic res_valid,
    input logic res_set,
    input logic [SLOT_W-1:0] res_slot,
    input logic res_last,
    input logic [NORM_W-1:0] res_norm
);

  localparam logic [TABLE_IDX_W-1:0] LAST_INDEX = TABLE_IDX_W'(TABLE_ENTRIES - 1);
  localparam int ORDER_DEPTH = 32;
  localparam int ORDER_W = $clog2(ORDER_DEPTH);

  typedef struct packed {
    logic set;
    logic [SLOT_W-1:0] slot;
    logic last;
  } sum_id_t;

  default clocking cb @(posedge clk);
  endclocking

  logic settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= 1'b0;
    end else begin
      settled <= 1'b1;
    end
  end

  default disable iff (!rst_n || flush || !settled);

  logic req_take;
  logic sum_take;
  logic last_write;
  logic filling;
  logic [TSET_W-1:0] fill_tset;
  logic [TABLE_IDX_W-1:0] next_index;

  assign req_take   = req_valid && req_ready;
  assign sum_take   = sum_valid && sum_ready;
  assign last_write = twrite_valid && (twrite_index == LAST_INDEX);

  // handshakes
  assert property (req_valid && !req_ready |=> req_valid && $stable(req));
  assert property (sum_valid && !sum_ready |=> sum_valid && $stable(
      {sum_set, sum_slot, sum_last, sum}
  ));
  assert property (sum_take |-> sum >= SUM_W'(1) << EXP_FRAC || sum == '0);

  // one fill at a time, its entries in index order into its own set
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      filling <= 1'b0;
      fill_tset <= '0;
      next_index <= '0;
    end else begin
      if (req_take) begin
        filling <= 1'b1;
        fill_tset <= req.tset;
        next_index <= '0;
      end else if (twrite_valid) begin
        next_index <= twrite_index + 1'b1;
      end
      if (last_write) begin
        filling <= 1'b0;
      end
    end
  end

  assert property (req_take |-> !filling);
  assert property (twrite_valid |-> filling && twrite_tset == fill_tset);
  assert property (twrite_valid |-> twrite_index == next_index);
  assert property (done == $past(last_write));

  // set_ready falls at the request and rises after the last entry
  assert property (twrite_valid |-> !set_ready[twrite_tset]);
  assert property (req_take |=> !set_ready[$past(req.tset)]);

  for (genvar s = 0; s < TABLE_SETS; s++) begin : g_set
    assert property ($rose(set_ready[s]) |-> $past(last_write && twrite_tset == s));
    assert property (set_ready[s] && !(req_take && req.tset == s) |=> set_ready[s]);
  end

  // flush returns to the reset state
  assert property (@(posedge clk) disable iff (!rst_n) flush |=> set_ready == '0 && !done
                   && !twrite_valid && !res_valid);

  // reciprocals in the order of their sums
  sum_id_t order[ORDER_DEPTH];
  logic [ORDER_W-1:0] order_head;
  logic [ORDER_W-1:0] order_tail;
  logic [ORDER_W:0] order_count;
  sum_id_t res_id;

  assign res_id = '{set: res_set, slot: res_slot, last: res_last};

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      order_head  <= '0;
      order_tail  <= '0;
      order_count <= '0;
    end else begin
      if (sum_take) begin
        order[order_tail] <= '{set: sum_set, slot: sum_slot, last: sum_last};
        order_tail <= order_tail + 1'b1;
      end
      if (res_valid) begin
        order_head <= order_head + 1'b1;
      end
      order_count <= order_count + (ORDER_W + 1)'(sum_take) - (ORDER_W + 1)'(res_valid);
    end
  end

  assert property (order_count < (ORDER_W + 1)'(ORDER_DEPTH));
  assert property (res_valid |-> order_count != '0);
  assert property (res_valid |-> order[order_head] == res_id);
  assert property (res_valid |-> res_norm >= NORM_W'(NORM_MIN) && res_norm <= NORM_W'(U_FRAC_W));

endmodule

bind gw_nlu_eval gw_nlu_eval_chk u_gw_nlu_eval_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(ctl.flush),
    .req_valid(eval.req_valid),
    .req_ready(eval.req_ready),
    .req(eval.req),
    .done(eval.done),
    .twrite_valid(twrite.valid),
    .twrite_tset(twrite.tset),
    .twrite_index(twrite.index),
    .set_ready(twrite.set_ready),
    .sum_valid(recip.sum_valid),
    .sum_ready(recip.sum_ready),
    .sum_set(recip.sum_set),
    .sum_slot(recip.sum_slot),
    .sum_last(recip.sum_last),
    .sum(recip.sum),
    .res_valid(recip.res_valid),
    .res_set(recip.res_set),
    .res_slot(recip.res_slot),
    .res_last(recip.res_last),
    .res_norm(recip.res_norm)
);
