module gw_acc_buf_flat
  import gw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // lane sums in
    input logic lane_valid,
    input logic [LANES-1:0][ACC_W-1:0] lane_sum,
    input beat_tag_t lane_tag,
    // last-pass pixels out
    output logic acc_valid,
    output logic [LANES-1:0][ACC_W-1:0] acc,
    output beat_tag_t acc_tag
);

  gw_lane_if lane ();
  gw_acc_if acc_bus ();

  assign lane.valid = lane_valid;
  assign lane.sum = lane_sum;
  assign lane.tag = lane_tag;

  assign acc_valid = acc_bus.valid;
  assign acc = acc_bus.acc;
  assign acc_tag = acc_bus.tag;

  gw_acc_buf u_acc_buf (
      .clk  (clk),
      .rst_n(rst_n),
      .lane (lane.sink),
      .acc  (acc_bus.source)
  );

endmodule
