module gw_dma_wr_beats
  import gw_pkg::*;
  import gw_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic job_valid,
    output logic job_ready,
    input wr_job_t job,

    output logic burst_valid,
    input logic burst_ready,
    output wr_burst_t burst,

    output logic cmd_valid,
    input logic cmd_ready,
    output wr_beat_cmd_t cmd,

    output logic busy
);

  localparam int EXT_SHIFT = 3;
  localparam int EXT_ROWS = 1 << EXT_SHIFT;

  logic active;
  logic merged;
  logic [LAYER_W-1:0] layer;
  logic [ROWS_W-1:0] rows_left;
  logic [ROW_BYTES_W-1:0] row_bytes;
  logic [ADDR_W-1:0] pitch;
  logic [ADDR_W-1:0] next_row;
  logic [LANE_W-1:0] first_lane;
  logic [LANE_W-1:0] end_lane;
  logic first;
  logic [BEAT_AW-1:0] cur_beat;
  logic [BEATS_W-1:0] beats_left;
  logic [WR_LEN_W-1:0] burst_left;

  logic ext_many;
  logic [ROW_BYTES_W+EXT_SHIFT:0] ext_sum;
  logic [BEATS_W-1:0] ext_beats;
  logic extend;
  logic next_range;
  logic [ROW_BYTES_W:0] range_last;
  logic [PAGE_W:0] page_left;
  logic [WR_LEN_W-1:0] full_len;
  logic [WR_LEN_W-1:0] len;
  logic final_range;
  logic start;
  logic can_start;
  logic emit;
  logic last_beat;
  logic skip_load;

  function automatic logic [BEATS_W-1:0] row_beats(logic [LANE_W-1:0] lane,
                                                   logic [ROW_BYTES_W-1:0] bytes);
    logic [ROW_BYTES_W:0] last;
    last = {1'b0, bytes} + ROW_BYTES_W'(lane) - 1'b1;
    return BEATS_W'(last >> LANE_W) + 1'b1;
  endfunction

  // merged rows extend the range by up to eight rows a cycle, so that a short request does
  // not hold back its first burst while its length is worked out.
  assign ext_many = (rows_left >= ROWS_W'(EXT_ROWS));
  assign ext_sum = (ext_many ? {1'b0, row_bytes, EXT_SHIFT'(0)} : (ROW_BYTES_W + EXT_SHIFT + 1)'(row_bytes))
      + (ROW_BYTES_W + EXT_SHIFT + 1)'(end_lane);
  assign ext_beats = BEATS_W'(ext_sum >> LANE_W);
  assign extend = active && merged && (rows_left != '0);
  assign next_range = active && !merged && (rows_left != '0) && (beats_left == '0);
  assign range_last = {1'b0, row_bytes} + ROW_BYTES_W'(next_row[LANE_W-1:0]) - 1'b1;
  assign final_range = !merged || (rows_left == '0);

  // a burst starts only over beats that are already known to be whole, so while rows are
  // still being added it must stop short of the last known beat.
  assign page_left = (PAGE_W + 1)'(PAGE_BEATS) - (PAGE_W + 1)'(cur_beat[PAGE_W-1:0]);
  assign full_len = (page_left < (PAGE_W + 1)'(WR_BURST_BEATS)) ? WR_LEN_W'(page_left) :
      WR_LEN_W'(WR_BURST_BEATS);
  assign len = (beats_left < BEATS_W'(full_len)) ? WR_LEN_W'(beats_left) : full_len;
  assign can_start = final_range ? 1'b1 : (beats_left > BEATS_W'(full_len));
  assign start = (burst_left == '0);
  assign emit = active && !next_range && (beats_left != '0) && cmd_ready
      && (!start || can_start && burst_ready);
  assign last_beat = (beats_left == BEATS_W'(1)) && final_range;

  // a skipped request leaves one marker for the response side
  assign skip_load = !active && job_valid && job.skip;
  assign job_ready = !active && (!job.skip || burst_ready);

  assign burst_valid = emit && start || skip_load && burst_ready;
  always_comb begin
    burst = '0;
    burst.layer = active ? layer : job.req.layer;
    burst.addr = cur_beat;
    burst.len = AXI_LEN_W'(len - 1'b1);
    burst.req_last = !active || (rows_left == '0) && (beats_left <= BEATS_W'(full_len));
    burst.marker = !active;
  end

  assign cmd_valid = emit;
  always_comb begin
    cmd = '0;
    cmd.layer = layer;
    cmd.lo = first ? first_lane : '0;
    cmd.hi = last_beat ? end_lane : '1;
    cmd.last = start ? (len == WR_LEN_W'(1)) : (burst_left == WR_LEN_W'(1));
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
      first_lane <= '0;
      end_lane <= '0;
      first <= 1'b0;
      cur_beat <= '0;
      beats_left <= '0;
      burst_left <= '0;
    end else if (!active) begin
      if (job_valid && !job.skip) begin
        active <= 1'b1;
        merged <= job.merged;
        layer <= job.req.layer;
        rows_left <= job.req.rows - 1'b1;
        row_bytes <= job.req.row_bytes;
        pitch <= job.req.pitch;
        next_row <= job.req.base + job.req.pitch;
        first_lane <= job.req.base[LANE_W-1:0];
        end_lane <= LANE_W'(job.req.base[LANE_W-1:0] + job.req.row_bytes[LANE_W-1:0] - 1'b1);
        first <= 1'b1;
        cur_beat <= job.req.base[ADDR_W-1:LANE_W];
        beats_left <= row_beats(job.req.base[LANE_W-1:0], job.req.row_bytes);
        burst_left <= '0;
      end
    end else if (next_range) begin
      rows_left <= rows_left - 1'b1;
      next_row <= next_row + pitch;
      first_lane <= next_row[LANE_W-1:0];
      end_lane <= range_last[LANE_W-1:0];
      first <= 1'b1;
      cur_beat <= next_row[ADDR_W-1:LANE_W];
      beats_left <= BEATS_W'(range_last >> LANE_W) + 1'b1;
    end else begin
      if (emit && last_beat && (rows_left == '0)) begin
        active <= 1'b0;
      end
      if (extend) begin
        rows_left <= rows_left - (ext_many ? ROWS_W'(EXT_ROWS) : ROWS_W'(1));
        end_lane  <= ext_sum[LANE_W-1:0];
      end
      if (emit) begin
        first <= 1'b0;
        cur_beat <= cur_beat + 1'b1;
        burst_left <= (start ? len : burst_left) - 1'b1;
      end
      beats_left <= beats_left + (extend ? ext_beats : '0) - BEATS_W'(emit);
    end
  end

  assign busy = active;

endmodule
