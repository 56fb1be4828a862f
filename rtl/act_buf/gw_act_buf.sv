module gw_act_buf
  import gw_pkg::*;
  import gw_act_buf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    gw_fill_if.sink fill,
    gw_seg_if.act_buf seg,
    gw_beat_if.source beat
);

  localparam int SEG_W = $bits(seg_t);
  localparam int WALK_W = $bits(walk_t);

  // fill
  logic fill_ready;
  logic fill_write;

  // segment queue
  logic seg_q_valid;
  logic seg_q_ready;
  seg_t seg_q_data;

  // planner to walker
  logic plan_walk_valid;
  logic plan_walk_ready;
  walk_t plan_walk;
  logic walk_valid;
  logic walk_ready;
  walk_t walk;

  // column requests
  logic [READERS-1:0] req_valid;
  logic [READERS-1:0][ACT_AW-1:0] req_addr;
  logic [POS_W-1:0] req_pos;
  logic [POS_W-1:0] ring_head;

  // bank returns
  logic [ACT_BANKS-1:0][WORD_W-1:0] bus;
  logic [READERS-1:0] bus_valid;
  logic [READERS-1:0][BANK_W-1:0] bus_bank;
  logic [READERS-1:0][POS_W-1:0] bus_pos;

  // occupancy and bank use, read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(SEG_Q_DEPTH+1)-1:0] seg_q_count;
  logic [$clog2(RING_WORDS+1)-1:0] walk_q_count;
  logic [RING_COUNT_W-1:0] ring_count;
  logic [READERS-1:0] req_overflow;
  logic [ACT_BANKS-1:0] bank_read;
  logic [ACT_BANKS-1:0] bank_write;
  /* verilator lint_on UNUSEDSIGNAL */

  // readers
  logic [READERS-1:0] line_ready;
  logic [READERS-1:0][KCOLS-1:0][ACT_W-1:0] window;
  logic [POS_W-1:0] low_pos;
  logic [POS_W-1:0] high_pos;
  logic [KCOLS-1:0][OFF_W-1:0] tap_offset;
  logic [KCOLS-1:0] tap_high;
  logic [RING_WORDS-1:0] free;
  logic [1:0] free_num;

  // fill is accepted in every cycle out of reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_ready <= 1'b0;
    end else begin
      fill_ready <= 1'b1;
    end
  end

  assign fill.ready = fill_ready;
  assign fill_write = fill.valid && fill_ready;

  gw_fifo #(
      .WIDTH(SEG_W),
      .DEPTH(SEG_Q_DEPTH)
  ) u_seg_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (seg.flush),
      .in_valid (seg.valid),
      .in_ready (seg.ready),
      .in_data  (seg.seg),
      .out_valid(seg_q_valid),
      .out_ready(seg_q_ready),
      .out_data (seg_q_data),
      .count    (seg_q_count)
  );

  gw_act_buf_plan u_plan (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (seg.flush),
      .seg_valid (seg_q_valid),
      .seg_ready (seg_q_ready),
      .seg       (seg_q_data),
      .free_num  (free_num),
      .walk_valid(plan_walk_valid),
      .walk_ready(plan_walk_ready),
      .walk      (plan_walk),
      .req_valid (req_valid),
      .req_addr  (req_addr),
      .req_pos   (req_pos),
      .ring_head (ring_head),
      .ring_count(ring_count)
  );

  gw_fifo #(
      .WIDTH(WALK_W),
      .DEPTH(RING_WORDS)
  ) u_walk_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (seg.flush),
      .in_valid (plan_walk_valid),
      .in_ready (plan_walk_ready),
      .in_data  (plan_walk),
      .out_valid(walk_valid),
      .out_ready(walk_ready),
      .out_data (walk),
      .count    (walk_q_count)
  );

  gw_act_buf_store u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (seg.flush),
      .fill_write  (fill_write),
      .fill_addr   (fill.addr[ACT_AW-1:0]),
      .fill_data   (fill.data),
      .req_valid   (req_valid),
      .req_addr    (req_addr),
      .req_pos     (req_pos),
      .ring_head   (ring_head),
      .bus         (bus),
      .bus_valid   (bus_valid),
      .bus_bank    (bus_bank),
      .bus_pos     (bus_pos),
      .bank_read   (bank_read),
      .bank_write  (bank_write),
      .req_overflow(req_overflow)
  );

  for (genvar j = 0; j < READERS; j++) begin : g_reader
    gw_act_buf_line u_line (
        .clk       (clk),
        .rst_n     (rst_n),
        .flush     (seg.flush),
        .bus       (bus),
        .write     (bus_valid[j]),
        .write_bank(bus_bank[j]),
        .write_pos (bus_pos[j]),
        .free      (free),
        .low_pos   (low_pos),
        .high_pos  (high_pos),
        .tap_offset(tap_offset),
        .tap_high  (tap_high),
        .ready     (line_ready[j]),
        .window    (window[j])
    );
  end

  gw_act_buf_issue u_issue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (seg.flush),
      .walk_valid(walk_valid),
      .walk_ready(walk_ready),
      .walk      (walk),
      .line_ready(line_ready),
      .window    (window),
      .low_pos   (low_pos),
      .high_pos  (high_pos),
      .tap_offset(tap_offset),
      .tap_high  (tap_high),
      .free      (free),
      .free_num  (free_num),
      .beat_valid(beat.valid),
      .beat_act  (beat.act),
      .beat_pad  (beat.pad),
      .beat_tag  (beat.tag),
      .done      (seg.done)
  );

endmodule
