module gw_act_buf_chk
  import gw_pkg::*;
  import gw_act_buf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic fill_valid,
    input logic fill_ready,
    input logic [STORE_AW-1:0] fill_addr,
    input logic [WORD_W-1:0] fill_data,

    input logic seg_valid,
    input logic seg_ready,
    input seg_t seg,
    input logic done,

    input logic [$clog2(SEG_Q_DEPTH+1)-1:0] seg_q_count,
    input logic [$clog2(RING_WORDS+1)-1:0] walk_q_count,
    input logic [RING_COUNT_W-1:0] ring_count,
    input logic [READERS-1:0] req_overflow,
    input logic [ACT_BANKS-1:0] bank_read,
    input logic [ACT_BANKS-1:0] bank_write,
    input logic [POS_W-1:0] ring_head,
    input logic [POS_W-1:0] low_pos,
    input logic [1:0] free_num,

    input logic walk_busy,
    input logic walk_last,
    input logic [COL_W-1:0] walk_low_word,
    input logic walk_spans,
    input logic [COL_W-1:0] walk_last_word,

    input logic beat_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // only the order fields are checked
    input beat_tag_t beat_tag
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic in_row;
  logic [PIX_W-1:0] last_pixel;
  logic [MAP_W-1:0] last_col;

  /* verilator lint_off UNUSEDSIGNAL */  // only the row shape fields matter here
  function automatic logic signed [MAP_W+2:0] window_start_last(seg_t s);
    logic signed [MAP_W+2:0] start;
    start = s.stride2 ? {2'b00, s.out_width - 1'b1, 1'b0} : {3'b000, s.out_width - 1'b1};
    if (s.kernel != KERNEL_1X1 && s.pad_left) begin
      start = start - 1'b1;
    end
    return start;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // handshakes hold until taken
  assert property (fill_valid && !fill_ready |=> fill_valid);
  assert property (fill_valid && !fill_ready |=> $stable(fill_addr) && $stable(fill_data));
  assert property (seg_valid && !seg_ready |=> seg_valid && $stable(seg));

  // no fill is taken while in reset
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> !fill_ready);

  // Every window start must lie inside the row. The walker and the planner agree on a
  // row's last word only under this condition.
  assert property (seg_valid |-> seg.in_width != '0 && seg.out_width != '0);
  assert property (seg_valid |-> window_start_last(seg) < $signed({3'b000, seg.in_width}));

  // queue and ring bounds
  assert property (32'(seg_q_count) <= SEG_Q_DEPTH);
  assert property (32'(walk_q_count) <= RING_WORDS);
  assert property (32'(ring_count) <= RING_WORDS);
  assert property (32'(free_num) <= 32'(ring_count));
  assert property (req_overflow == '0);
  assert property (32'(ring_head) < RING_WORDS);
  assert property (32'(low_pos) < RING_WORDS);

  // the walker reads from the oldest open column
  assert property (walk_busy |-> low_pos == ring_head);

  // a row ends on the last word that the planner opened for it
  assert property (walk_busy && walk_last |-> walk_low_word + COL_W'(walk_spans) == walk_last_word);

  // one access per bank and cycle
  assert property ((bank_read & bank_write) == '0);

  // beat order within a row
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      in_row <= 1'b0;
    end else if (beat_valid) begin
      in_row <= !beat_tag.row_end;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      last_pixel <= beat_tag.pixel;
      last_col   <= beat_tag.out_col;
    end
  end

  assert property (beat_valid && in_row |-> beat_tag.pixel == last_pixel + 1'b1);
  assert property (beat_valid && in_row |-> beat_tag.out_col == last_col + 1'b1);
  assert property (beat_valid && !in_row |-> beat_tag.out_col == '0);
  assert property (beat_valid && beat_tag.chunk_first |-> beat_tag.out_col == '0);
  assert property (beat_valid && (beat_tag.pslot_end || beat_tag.slot_end) |-> beat_tag.row_end);
  assert property (done == (beat_valid && beat_tag.row_end));

endmodule

bind gw_act_buf gw_act_buf_chk u_gw_act_buf_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .flush         (seg.flush),
    .fill_valid    (fill.valid),
    .fill_ready    (fill.ready),
    .fill_addr     (fill.addr),
    .fill_data     (fill.data),
    .seg_valid     (seg.valid),
    .seg_ready     (seg.ready),
    .seg           (seg.seg),
    .done          (seg.done),
    .seg_q_count   (seg_q_count),
    .walk_q_count  (walk_q_count),
    .ring_count    (ring_count),
    .req_overflow  (req_overflow),
    .bank_read     (bank_read),
    .bank_write    (bank_write),
    .ring_head     (ring_head),
    .low_pos       (low_pos),
    .free_num      (free_num),
    .walk_busy     (u_issue.cur_valid),
    .walk_last     (u_issue.last),
    .walk_low_word (u_issue.low_word),
    .walk_spans    (u_issue.high_pos != u_issue.low_pos),
    .walk_last_word(u_issue.cur.last_word),
    .beat_valid    (beat.valid),
    .beat_tag      (beat.tag)
);
