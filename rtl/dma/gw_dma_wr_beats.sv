module gw_dma_wr_beats
  import gw_pkg::*;
  import gw_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic range_valid,
    output logic range_ready,
    input wr_range_t range,

    output logic burst_valid,
    input logic burst_ready,
    output wr_burst_t burst,

    output logic cmd_valid,
    input logic cmd_ready,
    output wr_beat_cmd_t cmd,

    output logic busy
);

  logic active;
  logic [LAYER_W-1:0] layer;
  logic [BEAT_AW-1:0] cur_beat;
  logic [BEATS_W-1:0] beats_left;
  logic [LANE_W-1:0] first_lane;
  logic [LANE_W-1:0] end_lane;
  logic first;
  logic req_last;
  logic [WR_LEN_W-1:0] burst_left;

  logic [PAGE_W:0] page_left;
  logic [WR_LEN_W-1:0] full_len;
  logic [WR_LEN_W-1:0] len;
  logic start;
  logic emit;
  logic range_end;
  logic marker;
  logic load;

  // bursts cut at the page and the burst limit
  assign page_left = (PAGE_W + 1)'(PAGE_BEATS) - (PAGE_W + 1)'(cur_beat[PAGE_W-1:0]);
  assign full_len = (page_left < (PAGE_W + 1)'(WR_BURST_BEATS)) ? WR_LEN_W'(page_left) :
      WR_LEN_W'(WR_BURST_BEATS);
  assign len = (beats_left < BEATS_W'(full_len)) ? WR_LEN_W'(beats_left) : full_len;
  assign start = (burst_left == '0);
  assign emit = active && cmd_ready && (!start || burst_ready);
  assign range_end = (beats_left == BEATS_W'(1));

  // the next range loads as the last beat of this one goes, and a skipped request leaves one
  // marker for the response side
  assign marker = range_valid && range.marker && !active;
  assign load = range_valid && !range.marker && (!active || emit && range_end);
  assign range_ready = load || marker && burst_ready;

  assign burst_valid = emit && start || marker;
  always_comb begin
    burst = '0;
    burst.layer = active ? layer : range.layer;
    burst.addr = cur_beat;
    burst.len = AXI_LEN_W'(len - 1'b1);
    burst.req_last = !active || req_last && (beats_left <= BEATS_W'(full_len));
    burst.marker = !active;
  end

  assign cmd_valid = emit;
  always_comb begin
    cmd = '0;
    cmd.layer = layer;
    cmd.lo = first ? first_lane : '0;
    cmd.hi = range_end ? end_lane : '1;
    cmd.last = start ? (len == WR_LEN_W'(1)) : (burst_left == WR_LEN_W'(1));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      layer <= '0;
      cur_beat <= '0;
      beats_left <= '0;
      first_lane <= '0;
      end_lane <= '0;
      first <= 1'b0;
      req_last <= 1'b0;
      burst_left <= '0;
    end else if (load) begin
      active <= 1'b1;
      layer <= range.layer;
      cur_beat <= range.addr;
      beats_left <= range.beats;
      first_lane <= range.first_lane;
      end_lane <= range.end_lane;
      first <= 1'b1;
      req_last <= range.req_last;
      burst_left <= '0;
    end else if (emit) begin
      if (range_end) begin
        active <= 1'b0;
      end
      first <= 1'b0;
      cur_beat <= cur_beat + 1'b1;
      beats_left <= beats_left - 1'b1;
      burst_left <= (start ? len : burst_left) - 1'b1;
    end
  end

  assign busy = active;

endmodule
