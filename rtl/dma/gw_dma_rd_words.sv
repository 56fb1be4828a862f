module gw_dma_rd_words
  import gw_pkg::*;
  import gw_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [QUEUE_DEPTH-1:0] squash,

    input logic geom_valid,
    output logic geom_ready,
    input rd_geom_t geom,

    output logic word_valid,
    input logic word_ready,
    output rd_word_t word,

    output logic busy
);

  localparam int BEAT_IDX_W = OFFSET_W - LANE_W;

  logic active;
  client_e client;
  logic [LAYER_W-1:0] layer;
  logic merged;
  logic [ROW_BYTES_W-1:0] row_bytes;
  logic [OFFSET_W-1:0] pitch;
  logic [OFFSET_W-1:0] pos;
  logic [OFFSET_W-1:0] row_start;
  logic [ROW_BYTES_W-1:0] row_left;
  logic [ROWS_W-1:0] rows_left;
  logic [BEAT_IDX_W-1:0] prev_beat;
  logic new_range;
  logic [STORE_AW-1:0] addr;
  logic [STORE_AW-1:0] row_addr;
  logic [STORE_AW-1:0] store_step;
  logic [STORE_AW-1:0] next_row_addr;

  logic [COUNT_W-1:0] count;
  logic [OFFSET_W-1:0] last;
  logic [BEAT_IDX_W-1:0] first_beat;
  logic [BEAT_IDX_W-1:0] last_beat;
  logic [1:0] span;
  logic line_end;
  logic req_end;
  logic drain;
  logic step;

  // bytes of this word and the beats it spans
  assign count = (row_left > ROW_BYTES_W'(WORD_BYTES)) ? COUNT_W'(WORD_BYTES) : COUNT_W'(row_left);
  assign last = pos + OFFSET_W'(count) - 1'b1;
  assign first_beat = pos[OFFSET_W-1:LANE_W];
  assign last_beat = last[OFFSET_W-1:LANE_W];
  assign span = 2'(last_beat - first_beat);
  assign line_end = (row_left <= ROW_BYTES_W'(WORD_BYTES));
  assign req_end = line_end && (rows_left == '0);
  assign drain = squash[layer];
  assign next_row_addr = row_addr + store_step;

  always_comb begin
    word = '0;
    word.client = client;
    word.layer = layer;
    word.addr = addr;
    word.drain = drain;
    word.advance = new_range ? span + 1'b1 : 2'(last_beat - prev_beat);
    word.pos = {2'd2 - span, pos[LANE_W-1:0]};
    word.span = span;
    word.line_end = line_end;
    word.req_end = req_end || drain;
  end

  assign word_valid = active;
  assign step = active && word_ready;
  assign geom_ready = !active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      client <= CLIENT_ACT;
      layer <= '0;
      merged <= 1'b0;
      row_bytes <= '0;
      pitch <= '0;
      pos <= '0;
      row_start <= '0;
      row_left <= '0;
      rows_left <= '0;
      prev_beat <= '0;
      new_range <= 1'b0;
      addr <= '0;
      row_addr <= '0;
      store_step <= '0;
    end else if (!active) begin
      if (geom_valid) begin
        active <= 1'b1;
        client <= geom.client;
        layer <= geom.layer;
        merged <= geom.merged;
        row_bytes <= geom.row_bytes;
        pitch <= geom.pitch;
        pos <= geom.base;
        row_start <= geom.base;
        row_left <= geom.row_bytes;
        rows_left <= geom.rows - 1'b1;
        new_range <= 1'b1;
        addr <= geom.dest;
        row_addr <= geom.dest;
        store_step <= geom.store_step;
      end
    end else if (step) begin
      if (drain || req_end) begin
        active <= 1'b0;
      end
      prev_beat <= last_beat;
      if (line_end) begin
        addr <= next_row_addr;
        row_addr <= next_row_addr;
        rows_left <= rows_left - 1'b1;
        row_left <= row_bytes;
        if (merged) begin
          pos <= last + 1'b1;
          new_range <= 1'b0;
        end else begin
          pos <= row_start + pitch;
          row_start <= row_start + pitch;
          new_range <= 1'b1;
        end
      end else begin
        addr <= addr + 1'b1;
        pos <= last + 1'b1;
        row_left <= row_left - ROW_BYTES_W'(WORD_BYTES);
        new_range <= 1'b0;
      end
    end
  end

  assign busy = active;

endmodule
