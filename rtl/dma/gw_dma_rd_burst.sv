module gw_dma_rd_burst
  import gw_pkg::*;
  import gw_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [QUEUE_DEPTH-1:0] squash,

    input logic req_valid,
    output logic req_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // client and destination are the word walker's
    input rd_req_t req,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic ar_valid,
    input logic ar_ready,
    output logic [ADDR_W-1:0] ar_addr,
    output logic [AXI_LEN_W-1:0] ar_len,

    output logic track_valid,
    input logic track_ready,
    output rd_track_t track,

    input  logic burst_done,
    output logic busy
);

  logic active;
  logic merged;
  logic [LAYER_W-1:0] layer;
  logic [ROWS_W-1:0] rows_left;
  logic [ROW_BYTES_W-1:0] row_bytes;
  logic [ADDR_W-1:0] pitch;
  logic [ADDR_W-1:0] next_row;
  logic [LANE_W-1:0] end_lane;
  logic [BEAT_AW-1:0] cur_beat;
  logic [BEATS_W-1:0] beats_left;
  logic [RD_OUT_W-1:0] outstanding;

  logic [ROW_BYTES_W:0] ext_sum;
  logic [BEATS_W-1:0] ext_beats;
  logic extend;
  logic next_range;
  logic [ROW_BYTES_W:0] range_last;
  logic [PAGE_W:0] page_left;
  logic [RD_LEN_W-1:0] full_len;
  logic [RD_LEN_W-1:0] len;
  logic enough;
  logic more;
  logic final_range;
  logic slot_free;
  logic issue;
  logic req_last;
  logic squashed;
  logic load;
  logic load_squashed;
  logic marker;

  // beats covered by a row starting at lane
  function automatic logic [BEATS_W-1:0] row_beats(logic [LANE_W-1:0] lane,
                                                   logic [ROW_BYTES_W-1:0] bytes);
    logic [ROW_BYTES_W:0] last;
    last = {1'b0, bytes} + ROW_BYTES_W'(lane) - 1'b1;
    return BEATS_W'(last >> LANE_W) + 1'b1;
  endfunction

  // merged rows extend the range by one row per cycle
  assign ext_sum = {1'b0, row_bytes} + ROW_BYTES_W'(end_lane);
  assign ext_beats = BEATS_W'(ext_sum >> LANE_W);
  assign extend = active && merged && (rows_left != '0);
  assign next_range = active && !merged && (rows_left != '0) && (beats_left == '0);
  assign range_last = {1'b0, row_bytes} + ROW_BYTES_W'(next_row[LANE_W-1:0]) - 1'b1;

  // burst cut at the page, the range end and the burst limit
  assign page_left = (PAGE_W + 1)'(PAGE_BEATS) - (PAGE_W + 1)'(cur_beat[PAGE_W-1:0]);
  assign full_len = (page_left < (PAGE_W + 1)'(RD_BURST_BEATS)) ? RD_LEN_W'(page_left) :
      RD_LEN_W'(RD_BURST_BEATS);
  assign enough = (beats_left >= BEATS_W'(full_len));
  assign len = enough ? full_len : RD_LEN_W'(beats_left);
  assign final_range = !merged || (rows_left == '0);
  assign req_last = (rows_left == '0) && (beats_left <= BEATS_W'(full_len));

  // while rows are still being added the last known beat is held back, because the rows that
  // follow can end inside it and the request must finish with a burst carrying req_last
  assign more = (beats_left > BEATS_W'(full_len));

  assign squashed = squash[layer];
  assign slot_free = !ar_valid || ar_ready;
  assign issue = active && !squashed && (beats_left != '0) && (more || final_range) && slot_free
      && track_ready && (outstanding < RD_OUT_W'(RD_OUTSTANDING));

  // request start, or a marker in place of a squashed request
  assign req_ready = !active && (!squash[req.layer] || track_ready);
  assign load = req_valid && req_ready;
  assign load_squashed = load && squash[req.layer];
  assign marker = active && squashed && track_ready || load_squashed;

  assign track_valid = issue || marker;
  always_comb begin
    track = '0;
    track.layer = active ? layer : req.layer;
    track.addr = cur_beat;
    track.req_last = marker || req_last;
    track.marker = marker;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      merged <= 1'b0;
      layer <= '0;
      rows_left <= '0;
      row_bytes <= '0;
      pitch <= '0;
      next_row <= '0;
      end_lane <= '0;
      cur_beat <= '0;
      beats_left <= '0;
    end else if (load) begin
      if (!squash[req.layer]) begin
        active <= 1'b1;
      end
      merged <= (req.pitch == ADDR_W'(req.row_bytes));
      layer <= req.layer;
      rows_left <= req.rows - 1'b1;
      row_bytes <= req.row_bytes;
      pitch <= req.pitch;
      next_row <= req.base + req.pitch;
      end_lane <= LANE_W'(req.base[LANE_W-1:0] + req.row_bytes[LANE_W-1:0] - 1'b1);
      cur_beat <= req.base[ADDR_W-1:LANE_W];
      beats_left <= row_beats(req.base[LANE_W-1:0], req.row_bytes);
    end else if (active) begin
      if (marker || issue && req_last) begin
        active <= 1'b0;
      end

      if (next_range) begin
        rows_left  <= rows_left - 1'b1;
        next_row   <= next_row + pitch;
        end_lane   <= range_last[LANE_W-1:0];
        cur_beat   <= next_row[ADDR_W-1:LANE_W];
        beats_left <= BEATS_W'(range_last >> LANE_W) + 1'b1;
      end else begin
        if (extend) begin
          rows_left <= rows_left - 1'b1;
          end_lane  <= ext_sum[LANE_W-1:0];
        end
        if (issue) begin
          cur_beat <= cur_beat + BEAT_AW'(len);
        end
        beats_left <= beats_left + (extend ? ext_beats : '0) - (issue ? BEATS_W'(len) : '0);
      end
    end
  end

  // address channel register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid <= 1'b0;
      ar_addr  <= '0;
      ar_len   <= '0;
    end else if (issue) begin
      ar_valid <= 1'b1;
      ar_addr  <= {cur_beat, LANE_W'(0)};
      ar_len   <= AXI_LEN_W'(len - 1'b1);
    end else if (ar_ready) begin
      ar_valid <= 1'b0;
    end
  end

  // bursts issued and not yet complete, the one in the register included
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + RD_OUT_W'(issue) - RD_OUT_W'(burst_done);
    end
  end

  assign busy = active || ar_valid || (outstanding != '0);

endmodule
