module gw_pe_array
  import gw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    gw_mult_if.sink mult,
    gw_wset_if.pe wset,
    gw_lane_if.source lane
);

  logic stage1_valid;
  logic stage2_valid;
  beat_tag_t stage1_tag;
  beat_tag_t stage2_tag;

  logic [TERMS-1:0][MULTIPLES-1:0][MULT_W-1:0] shared;
  logic [LANES-1:0][ACC_W-1:0] lane_sum;

  // generators of groups 0 to SLOTS-1 go to every lane
  assign shared = mult.mult[TERMS-1:0];

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic [TERMS-1:0][CODE_W-1:0] code;

    assign code = wset.code[mult.tag.wset][l];

    gw_pe_lane u_lane (
        .clk(clk),
        .in_valid(mult.valid),
        .stage1_valid(stage1_valid),
        .stage2_valid(stage2_valid),
        .shared(shared),
        .own(mult.mult[l*TAPS+:TAPS]),
        .dw(mult.tag.dw),
        .code(code),
        .sum(lane_sum[l])
    );
  end

  assign lane.sum = lane_sum;

  // valid and tag follow the three stages
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      stage2_valid <= 1'b0;
      lane.valid   <= 1'b0;
    end else begin
      stage1_valid <= mult.valid;
      stage2_valid <= stage1_valid;
      lane.valid   <= stage2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mult.valid) begin
      stage1_tag <= mult.tag;
    end
    if (stage1_valid) begin
      stage2_tag <= stage1_tag;
    end
    if (stage2_valid) begin
      lane.tag <= stage2_tag;
    end
  end

endmodule
