module gw_mult_bank
  import gw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    gw_beat_if.sink beat,
    gw_mult_if.source mult
);

  localparam int SHIFT_W = MULT_W - DIFF_W;

  logic [GENS-1:0][MULTIPLES-1:0][MULT_W-1:0] multiples;

  for (genvar i = 0; i < LANES; i++) begin : g_group
    for (genvar t = 0; t < TAPS; t++) begin : g_tap
      localparam int G = i * TAPS + t;

      logic signed [DIFF_W-1:0] diff;
      logic signed [MULT_W-1:0] d1;
      logic signed [MULT_W-1:0] d3;
      logic signed [MULT_W-1:0] d5;
      logic signed [MULT_W-1:0] d7;

      // difference to the zero point
      always_comb begin
        if (beat.pad[i][t]) begin
          diff = '0;
        end else begin
          diff = DIFF_W'($signed(beat.act[i][t])) - DIFF_W'($signed(beat.tag.zx));
        end
      end

      // odd multiples
      assign d1 = {{SHIFT_W{diff[DIFF_W-1]}}, diff};
      assign d3 = d1 + (d1 <<< 1);
      assign d5 = d1 + (d1 <<< 2);
      assign d7 = (d1 <<< 3) - d1;

      assign multiples[G][0] = d1;
      assign multiples[G][1] = d3;
      assign multiples[G][2] = d5;
      assign multiples[G][3] = d7;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mult.valid <= 1'b0;
    end else begin
      mult.valid <= beat.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (beat.valid) begin
      mult.mult <= multiples;
      mult.tag  <= beat.tag;
    end
  end

endmodule
