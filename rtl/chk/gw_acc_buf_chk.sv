module gw_acc_buf_chk
  import gw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic lane_valid,
    input beat_tag_t lane_tag,
    input logic acc_valid,
    input beat_tag_t acc_tag,
    input logic c_valid,
    input logic c_first,
    input logic [LANES-1:0][ACC_W-1:0] c_sum,
    input logic [LANES-1:0][ACC_W-1:0] c_prior,
    input logic rd_en,
    input logic wr_en,
    input logic pend_load,
    input logic pend_dirty,
    input logic d_pair_done,
    input logic build_valid,
    input logic [PIX_W-1:0] build_pixel,
    input logic [PIX_W-2:0] d_pair
);

  localparam int LATENCY = 4;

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

  // accumulator bound
  function automatic logic [LANES-1:0] wraps(logic [LANES-1:0][ACC_W-1:0] sum,
                                             logic [LANES-1:0][ACC_W-1:0] prior);
    logic [LANES-1:0] flags;
    logic [ACC_W-1:0] total;
    for (int l = 0; l < LANES; l++) begin
      total = sum[l] + prior[l];
      flags[l] = (sum[l][ACC_W-1] == prior[l][ACC_W-1]) && (total[ACC_W-1] != sum[l][ACC_W-1]);
    end
    return flags;
  endfunction

  assert property (c_valid && !c_first |-> wraps(c_sum, c_prior) == '0);

  // pass order
  logic prev_valid;
  logic [PIX_W-1:0] prev_pixel;
  logic prev_first;
  logic prev_last;
  logic band_known;
  logic [PIX_W-1:0] band_last;
  logic in_step;
  logic in_wrap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_valid <= 1'b0;
      prev_pixel <= '0;
      prev_first <= 1'b0;
      prev_last  <= 1'b0;
      band_known <= 1'b0;
      band_last  <= '0;
    end else if (lane_valid) begin
      prev_valid <= 1'b1;
      prev_pixel <= lane_tag.pixel;
      prev_first <= lane_tag.first_pass;
      prev_last  <= lane_tag.last_pass;
      if (lane_tag.first_pass) begin
        band_known <= 1'b0;
      end else if (lane_tag.pixel == '0) begin
        band_known <= 1'b1;
        band_last  <= prev_pixel;
      end
    end
  end

  assign in_step = (lane_tag.pixel == prev_pixel + 1'b1) && (lane_tag.first_pass == prev_first)
      && (lane_tag.last_pass == prev_last);
  assign in_wrap = (lane_tag.pixel == '0) && !prev_last
      && (!band_known || (prev_pixel == band_last));

  // a later pass continues the band that the previous beat belongs to
  assert property (lane_valid && !lane_tag.first_pass |-> prev_valid && (in_step || in_wrap));
  assert property (lane_valid && lane_tag.first_pass && (lane_tag.pixel != '0) |-> in_step);

  // valid and tag
  assert property (acc_valid |-> acc_tag.last_pass);
  assert property (acc_valid == $past(lane_valid && lane_tag.last_pass, LATENCY));
  assert property (acc_valid |-> acc_tag == $past(lane_tag, LATENCY));

  // quiet in reset once its first edge has passed
  // starts known at time zero because the first edge has no earlier reset to refer to
  logic reset_held = 1'b0;

  always_ff @(posedge clk) begin
    reset_held <= !rst_n;
  end

  assert property (disable iff (1'b0) !rst_n && reset_held |-> !acc_valid);

  // no store access while reset is held
  assert property (disable iff (1'b0) !rst_n && reset_held |-> !rd_en && !wr_en);

  // port and write buffer
  assert property (!(rd_en && wr_en));
  assert property (rd_en |=> !rd_en);
  assert property (pend_load |-> !pend_dirty || wr_en);
  assert property (d_pair_done |-> build_valid && (build_pixel == {d_pair, 1'b0}));

endmodule

bind gw_acc_buf gw_acc_buf_chk u_gw_acc_buf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lane_valid(lane.valid),
    .lane_tag(lane.tag),
    .acc_valid(acc.valid),
    .acc_tag(acc.tag),
    .c_valid(c_valid),
    .c_first(c_tag.first_pass),
    .c_sum(c_sum),
    .c_prior(c_prior),
    .rd_en(rd_en),
    .wr_en(wr_en),
    .pend_load(pend_load),
    .pend_dirty(pend_dirty),
    .d_pair_done(d_pair_done),
    .build_valid(build_valid),
    .build_pixel(build_pixel),
    .d_pair(d_tag.pixel[PIX_W-1:1])
);
