module gw_mult_bank_flat
  import gw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // beat in
    input logic beat_valid,
    input logic [LANES-1:0][TAPS-1:0][ACT_W-1:0] beat_act,
    input logic [LANES-1:0][TAPS-1:0] beat_pad,
    input beat_tag_t beat_tag,
    // multiples out
    output logic mult_valid,
    output logic [GENS-1:0][MULTIPLES-1:0][MULT_W-1:0] mult,
    output beat_tag_t mult_tag
);

  gw_beat_if beat ();
  gw_mult_if mult_bus ();

  assign beat.valid = beat_valid;
  assign beat.act = beat_act;
  assign beat.pad = beat_pad;
  assign beat.tag = beat_tag;

  assign mult_valid = mult_bus.valid;
  assign mult = mult_bus.mult;
  assign mult_tag = mult_bus.tag;

  gw_mult_bank u_mult_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .beat (beat.sink),
      .mult (mult_bus.source)
  );

endmodule
