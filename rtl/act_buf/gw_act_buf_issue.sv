module gw_act_buf_issue
  import gw_pkg::*;
  import gw_act_buf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input  logic  walk_valid,
    output logic  walk_ready,
    input  walk_t walk,

    input logic [READERS-1:0] line_ready,
    input logic [READERS-1:0][KCOLS-1:0][ACT_W-1:0] window,

    output logic [POS_W-1:0] low_pos,
    output logic [POS_W-1:0] high_pos,
    output logic [KCOLS-1:0][OFF_W-1:0] tap_offset,
    output logic [KCOLS-1:0] tap_high,

    output logic [RING_WORDS-1:0] free,
    output logic [1:0] free_num,

    output logic beat_valid,
    output logic [LANES-1:0][TAPS-1:0][ACT_W-1:0] beat_act,
    output logic [LANES-1:0][TAPS-1:0] beat_pad,
    output beat_tag_t beat_tag,
    output logic done
);

  typedef struct packed {
    logic [COL_W-1:0] low_word;
    logic [COL_W-1:0] high_word;
    logic [KCOLS-1:0][OFF_W-1:0] offset;
    logic [KCOLS-1:0] high;
    logic [KCOLS-1:0] pad;
  } place_t;

  // current beat
  logic cur_valid;
  logic [POS_W-1:0] next_base;
  /* verilator lint_off UNUSEDSIGNAL */  // pixel and column fields are replaced per beat
  walk_t cur;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MAP_W-1:0] ox;
  logic [MAP_W-1:0] remaining;
  logic last;
  logic [PIX_W-1:0] pixel;
  logic signed [XCOL_W-1:0] col;
  logic [COL_W-1:0] low_word;
  logic [KCOLS-1:0] tap_pad;

  logic all_ready;
  logic issue;
  logic load;
  logic step;

  // next beat
  logic signed [XCOL_W-1:0] step_col;
  logic signed [XCOL_W-1:0] load_col;
  logic signed [XCOL_W-1:0] next_col;
  place_t load_place;
  place_t step_place;
  place_t next_place;
  logic [POS_W-1:0] next_low_pos;
  logic [POS_W-1:0] next_high_pos;
  logic [MAP_W-1:0] next_remaining;

  function automatic place_t place(logic signed [XCOL_W-1:0] start, logic [MAP_W-1:0] width,
                                   logic one_by_one);
    place_t result;
    logic signed [XCOL_W-1:0] width_last;
    logic signed [XCOL_W-1:0] reach;
    logic signed [XCOL_W-1:0] column;
    width_last = XCOL_W'(width) - 1'b1;
    reach = one_by_one ? start : start + XCOL_W'(KCOLS - 1);
    if (reach > width_last) begin
      reach = width_last;
    end
    result.low_word  = (start < 0) ? '0 : COL_W'(start >>> OFF_W);
    result.high_word = COL_W'(reach >>> OFF_W);
    for (int x = 0; x < KCOLS; x++) begin
      column = start + XCOL_W'(x);
      result.offset[x] = column[OFF_W-1:0];
      result.high[x] = (column >= 0) && (COL_W'(column >>> OFF_W) != result.low_word);
      result.pad[x] = (column < 0) || (column > width_last);
    end
    return result;
  endfunction

  // issue when every active reader holds its words
  assign all_ready = &(line_ready | ~cur.active);
  assign issue = cur_valid && all_ready;
  assign walk_ready = !cur_valid || (issue && last);
  assign load = walk_valid && walk_ready;
  assign step = issue && !last;

  assign step_col = col + (cur.stride2 ? XCOL_W'(2) : XCOL_W'(1));
  assign load_col = walk.pad_left ? -XCOL_W'(1) : '0;
  assign next_col = load ? load_col : step_col;
  assign load_place = place(load_col, walk.in_width, walk.one_by_one);
  assign step_place = place(step_col, cur.in_width, cur.one_by_one);
  assign next_place = load ? load_place : step_place;
  assign next_remaining = load ? walk.out_width - 1'b1 : remaining - 1'b1;

  always_comb begin
    if (load) begin
      next_low_pos = (issue && last) ? pos_inc(high_pos) : next_base;
    end else if (step_place.low_word != low_word) begin
      next_low_pos = pos_inc(low_pos);
    end else begin
      next_low_pos = low_pos;
    end
    next_high_pos = (next_place.high_word != next_place.low_word) ? pos_inc(next_low_pos) :
        next_low_pos;
  end

  // the next row starts on the word after this row's last
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      next_base <= '0;
    end else if (issue && last) begin
      next_base <= pos_inc(high_pos);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      cur_valid <= 1'b0;
      low_pos   <= '0;
      high_pos  <= '0;
    end else if (load || step) begin
      cur_valid <= 1'b1;
      low_pos   <= next_low_pos;
      high_pos  <= next_high_pos;
    end else if (issue) begin
      cur_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur        <= '0;
      ox         <= '0;
      pixel      <= '0;
      col        <= '0;
      remaining  <= '0;
      last       <= 1'b0;
      low_word   <= '0;
      tap_offset <= '0;
      tap_high   <= '0;
      tap_pad    <= '0;
    end else begin
      if (load) begin
        cur   <= walk;
        ox    <= '0;
        pixel <= walk.tag.pixel;
      end else if (step) begin
        ox    <= ox + 1'b1;
        pixel <= pixel + 1'b1;
      end
      if (load || step) begin
        col        <= next_col;
        remaining  <= next_remaining;
        last       <= (next_remaining == '0);
        low_word   <= next_place.low_word;
        tap_offset <= next_place.offset;
        tap_high   <= next_place.high;
        tap_pad    <= next_place.pad;
      end
    end
  end

  // words the walker is done with
  always_comb begin
    free = '0;
    free_num = 2'd0;
    if (issue && last) begin
      free[low_pos] = 1'b1;
      free[high_pos] = 1'b1;
      free_num = (high_pos != low_pos) ? 2'd2 : 2'd1;
    end else if (issue && (step_place.low_word != low_word)) begin
      free[low_pos] = 1'b1;
      free_num = 2'd1;
    end
  end

  // beat output
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      beat_valid <= 1'b0;
      done <= 1'b0;
    end else begin
      beat_valid <= issue;
      done <= issue && last;
    end
  end

  for (genvar i = 0; i < LANES; i++) begin : g_group
    for (genvar t = 0; t < TAPS; t++) begin : g_tap
      localparam int WINDOW_READER = i * KROWS + t / KCOLS;
      localparam int WINDOW_TAP = t % KCOLS;
      localparam int POINT_READER = i * TAPS + t;

      logic pad;
      logic [ACT_W-1:0] act;

      if (POINT_READER < TERMS) begin : g_point
        always_comb begin
          if (cur.one_by_one) begin
            pad = !cur.active[POINT_READER] || tap_pad[0];
            act = window[POINT_READER][0];
          end else begin
            pad = !cur.active[WINDOW_READER] || tap_pad[WINDOW_TAP];
            act = window[WINDOW_READER][WINDOW_TAP];
          end
        end
      end else begin : g_window
        always_comb begin
          pad = cur.one_by_one || !cur.active[WINDOW_READER] || tap_pad[WINDOW_TAP];
          act = window[WINDOW_READER][WINDOW_TAP];
        end
      end

      // padded bytes go out as zero so that stale ring data never toggles the array
      always_ff @(posedge clk) begin
        if (issue) begin
          beat_pad[i][t] <= pad;
          beat_act[i][t] <= pad ? '0 : act;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      beat_tag <= cur.tag;
      beat_tag.pixel <= pixel;
      beat_tag.out_col <= ox;
      beat_tag.chunk_first <= cur.tag.chunk_first && (ox == '0);
      beat_tag.pslot_end <= cur.tag.pslot_end && last;
      beat_tag.slot_end <= cur.tag.slot_end && last;
      beat_tag.row_end <= last;
    end
  end

endmodule
