module gw_dma_wr_range
  import gw_pkg::*;
  import gw_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic job_valid,
    output logic job_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // the buffer address is the reader's
    input wr_job_t job,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic range_valid,
    input logic range_ready,
    output wr_range_t range,

    output logic busy
);

  localparam int SUM_W = BEATS_W + LANE_W;

  logic active;
  logic skip;
  logic merged;
  logic [LAYER_W-1:0] layer;
  logic [ROWS_W-1:0] rows_left;
  logic [ROW_BYTES_W-1:0] row_bytes;
  logic [ADDR_W-1:0] pitch;
  logic [ADDR_W-1:0] row_addr;
  logic [ROWS_W-1:0] multiplier;
  logic [SUM_W-1:0] addend;
  logic [SUM_W-1:0] total;

  logic [SUM_W-1:0] row_sum;
  logic [SUM_W-1:0] range_sum;
  logic summing;
  logic take;

  // a merged request is one range of rows times row bytes, summed over the bits of rows
  assign summing = active && merged && !skip && (multiplier != '0);

  // lane plus bytes plus 15, so that the beats are the bits above the lane
  assign row_sum = SUM_W'(row_addr[LANE_W-1:0]) + SUM_W'(row_bytes) + SUM_W'(BEAT_BYTES - 1);
  assign range_sum = merged ? total : row_sum;

  assign range_valid = active && !summing;
  assign take = range_valid && range_ready;
  assign job_ready = !active;

  always_comb begin
    range = '0;
    range.layer = layer;
    range.addr = row_addr[ADDR_W-1:LANE_W];
    range.beats = BEATS_W'(range_sum >> LANE_W);
    range.first_lane = row_addr[LANE_W-1:0];
    range.end_lane = range_sum[LANE_W-1:0];
    range.req_last = skip || merged || (rows_left == '0);
    range.marker = skip;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active <= 1'b0;
      skip <= 1'b0;
      merged <= 1'b0;
      layer <= '0;
      rows_left <= '0;
      row_bytes <= '0;
      pitch <= '0;
      row_addr <= '0;
      multiplier <= '0;
      addend <= '0;
      total <= '0;
    end else if (!active) begin
      if (job_valid) begin
        active <= 1'b1;
        skip <= job.skip;
        merged <= job.merged;
        layer <= job.req.layer;
        rows_left <= job.req.rows - 1'b1;
        row_bytes <= job.req.row_bytes;
        pitch <= job.req.pitch;
        row_addr <= job.req.base;
        multiplier <= job.req.rows;
        addend <= SUM_W'(job.req.row_bytes);
        total <= SUM_W'(job.req.base[LANE_W-1:0]) + SUM_W'(BEAT_BYTES - 1);
      end
    end else if (summing) begin
      multiplier <= multiplier >> 1;
      addend <= addend << 1;
      if (multiplier[0]) begin
        total <= total + addend;
      end
    end else if (take) begin
      row_addr  <= row_addr + pitch;
      rows_left <= rows_left - 1'b1;
      if (range.req_last) begin
        active <= 1'b0;
      end
    end
  end

  assign busy = active;

endmodule
