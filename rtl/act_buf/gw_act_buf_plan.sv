module gw_act_buf_plan
  import gw_pkg::*;
  import gw_act_buf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input  logic seg_valid,
    output logic seg_ready,
    input  seg_t seg,

    input logic [1:0] free_num,

    output logic  walk_valid,
    input  logic  walk_ready,
    output walk_t walk,

    output logic [READERS-1:0] req_valid,
    output logic [READERS-1:0][ACT_AW-1:0] req_addr,
    output logic [POS_W-1:0] req_pos,

    output logic [POS_W-1:0] ring_head,
    output logic [RING_COUNT_W-1:0] ring_count
);

  // segment register
  logic a_valid;
  seg_t a_seg;
  logic a_to_b;

  logic one_by_one;
  logic [XCOL_W-1:0] span_last;
  logic [XCOL_W-1:0] col_last;
  logic [XCOL_W-1:0] width_last;
  logic [COL_W-1:0] a_last_word;
  logic [READERS-1:0][ACT_AW-1:0] a_line;
  logic [READERS-1:0] a_active;

  // column opener
  logic b_valid;
  logic [READERS-1:0][ACT_AW-1:0] b_line;
  logic [READERS-1:0] b_active;
  logic [COL_W-1:0] b_col;
  logic [COL_W-1:0] b_last_word;
  walk_t b_walk;
  logic open;
  logic b_done;

  logic [POS_W-1:0] write_pos;
  logic [POS_W-1:0] head_next;

  // shift-add product of a reader index and the channel pitch
  function automatic logic [ACT_AW-1:0] pitch_offset(int index, logic [ACT_AW-1:0] pitch);
    logic [ACT_AW-1:0] sum;
    sum = '0;
    for (int b = 0; b < $clog2(READERS); b++) begin
      if (index[b]) begin
        sum = sum + (pitch << b);
      end
    end
    return sum;
  endfunction

  assign seg_ready = !a_valid || a_to_b;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      a_valid <= 1'b0;
    end else if (seg_ready) begin
      a_valid <= seg_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (seg_ready && seg_valid) begin
      a_seg <= seg;
    end
  end

  // last word that any beat of the row touches
  assign one_by_one = (a_seg.kernel == KERNEL_1X1);
  assign span_last = a_seg.stride2 ? XCOL_W'({a_seg.out_width - 1'b1, 1'b0})
                                   : XCOL_W'(a_seg.out_width - 1'b1);
  assign width_last = XCOL_W'(a_seg.in_width) - 1'b1;

  always_comb begin
    col_last = one_by_one ? span_last : span_last + XCOL_W'(2) - XCOL_W'(a_seg.pad_left);
    if (col_last > width_last) begin
      col_last = width_last;
    end
    a_last_word = COL_W'(col_last >> OFF_W);
  end

  // line address and use of every reader
  for (genvar j = 0; j < READERS; j++) begin : g_line
    localparam int GROUP = j / KROWS;
    localparam int ROW = j % KROWS;

    always_comb begin
      if (one_by_one) begin
        a_line[j]   = a_seg.row_addr[0] + pitch_offset(j, a_seg.chan_stride);
        a_active[j] = (j < TERMS) && (CHUNK_CH_W'(j) < a_seg.chan_count) && !a_seg.row_pad[0];
      end else begin
        a_line[j] = a_seg.row_addr[ROW] + pitch_offset(GROUP, a_seg.chan_stride);
        a_active[j] = (GROUP < LANES) && (CHUNK_CH_W'(GROUP) < a_seg.chan_count) &&
            !a_seg.row_pad[ROW] && ((a_seg.kernel == KERNEL_DW3X3) || (GROUP < SLOTS));
      end
    end
  end

  // column opening
  assign open = b_valid && (ring_count != RING_COUNT_W'(RING_WORDS)) &&
      ((b_col != '0) || walk_ready);
  assign b_done = open && (b_col == b_last_word);
  assign a_to_b = a_valid && (!b_valid || b_done);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      b_valid <= 1'b0;
      b_col   <= '0;
    end else if (a_to_b) begin
      b_valid <= 1'b1;
      b_col   <= '0;
    end else if (b_done) begin
      b_valid <= 1'b0;
      b_col   <= '0;
    end else if (open) begin
      b_col <= b_col + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_line <= '0;
      b_active <= '0;
      b_last_word <= '0;
      b_walk <= '0;
    end else if (a_to_b) begin
      b_line <= a_line;
      b_active <= a_active;
      b_last_word <= a_last_word;
      b_walk.one_by_one <= one_by_one;
      b_walk.stride2 <= a_seg.stride2;
      b_walk.pad_left <= a_seg.pad_left && !one_by_one;
      b_walk.in_width <= a_seg.in_width;
      b_walk.out_width <= a_seg.out_width;
      b_walk.active <= a_active;
      b_walk.last_word <= a_last_word;
      b_walk.tag <= a_seg.tag;
    end else if (open) begin
      for (int j = 0; j < READERS; j++) begin
        b_line[j] <= b_line[j] + 1'b1;
      end
    end
  end

  assign walk = b_walk;

  assign walk_valid = open && (b_col == '0);
  assign req_valid = open ? b_active : '0;
  assign req_addr = b_line;
  assign req_pos = write_pos;

  // ring occupancy
  always_comb begin
    case (free_num)
      2'd1: head_next = pos_inc(ring_head);
      2'd2: head_next = pos_inc(pos_inc(ring_head));
      default: head_next = ring_head;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_pos  <= '0;
      ring_head  <= '0;
      ring_count <= '0;
    end else begin
      if (open) begin
        write_pos <= pos_inc(write_pos);
      end
      ring_head  <= head_next;
      ring_count <= ring_count + RING_COUNT_W'(open) - RING_COUNT_W'(free_num);
    end
  end

endmodule
