module gw_pe_array_chk
  import gw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic mult_valid,
    input beat_tag_t mult_tag,
    input logic lane_valid,
    input logic [LANES-1:0][ACC_W-1:0] lane_sum,
    input beat_tag_t lane_tag
);

  localparam int LATENCY = 3;
  localparam int MAG_MAX = 7;
  localparam int EXP_SCALE = 16;
  localparam int DIFF_MAX = 255;

  // two terms per code, each at most 7 * 2^4 times |x - zx| <= 255
  localparam logic signed [ACC_W-1:0] SUM_LIMIT =
      ACC_W'(2 * TERMS * MAG_MAX * DIFF_MAX * EXP_SCALE);

  logic [LATENCY-1:0] valid_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-2:0], mult_valid};
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  // $past reaches back a full pipeline, so history counts only once that much has passed since reset
  logic [LATENCY:0] settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= '0;
    end else begin
      settled <= {settled[LATENCY-1:0], 1'b1};
    end
  end

  default disable iff (!rst_n || !settled[LATENCY]);

  // fixed latency, tag carried with the beat
  assert property (lane_valid == valid_pipe[LATENCY-1]);
  assert property (lane_valid |-> lane_tag == $past(mult_tag, LATENCY));

  // lane sum magnitude
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic signed [ACC_W-1:0] value;

    assign value = lane_sum[l];

    assert property (lane_valid |-> value <= SUM_LIMIT && value >= -SUM_LIMIT);
  end

endmodule

bind gw_pe_array gw_pe_array_chk u_gw_pe_array_chk (
    .clk(clk),
    .rst_n(rst_n),
    .mult_valid(mult.valid),
    .mult_tag(mult.tag),
    .lane_valid(lane.valid),
    .lane_sum(lane.sum),
    .lane_tag(lane.tag)
);
