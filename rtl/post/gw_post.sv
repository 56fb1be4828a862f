module gw_post
  import gw_pkg::*;
  import gw_post_pkg::*;
(
    input logic clk,
    input logic rst_n,
    gw_acc_if.sink acc,
    gw_fill_if.sink fill,
    gw_obuf_rd_if.post obuf,
    gw_post_ctl_if.post ctl
);

  localparam int STAGES = 6;
  localparam int STAGE_TERMS = 1;
  localparam int STAGE_ROUND = 4;
  localparam int STAGE_OUT = 5;

  group_t [PSLOTS-1:0] groups;
  rec_t [LANES-1:0][PSLOTS-1:0] lane_recs;

  logic [STAGES:0] stage_valid;
  beat_tag_t [STAGES:0] stage_tag;

  logic [LANES-1:0][ACT_W-1:0] y;
  logic [LANES-1:0] sat;
  logic [LANES-1:0] sat_counted;
  logic [LANES-1:0][OUT_CH_W-1:0] sat_tree;
  logic [OUT_CH_W-1:0] sat_total;

  // parameter slots
  gw_post_params u_params (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (ctl.flush),
      .fill        (fill),
      .groups      (groups),
      .pslot_loaded(ctl.pslot_loaded),
      .pslot_bad   (ctl.pslot_bad),
      .pslot_layer (ctl.pslot_layer)
  );

  // beat tags along the requant pipeline
  assign stage_valid[0] = acc.valid;
  assign stage_tag[0]   = acc.tag;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.flush) begin
      stage_valid[STAGES:1] <= '0;
      stage_tag[STAGES:1]   <= '0;
    end else begin
      stage_valid[STAGES:1] <= stage_valid[STAGES-1:0];
      stage_tag[STAGES:1]   <= stage_tag[STAGES-1:0];
    end
  end

  // requant lanes
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    for (genvar p = 0; p < PSLOTS; p++) begin : g_slot
      assign lane_recs[l][p] = groups[p][l];
    end

    gw_post_lane u_lane (
        .clk        (clk),
        .recs       (lane_recs[l]),
        .acc        (acc.acc[l]),
        .pslot_in   (stage_tag[0].pslot),
        .pslot_terms(stage_tag[STAGE_TERMS].pslot),
        .pslot_round(stage_tag[STAGE_ROUND].pslot),
        .pslot_out  (stage_tag[STAGE_OUT].pslot),
        .y          (y[l]),
        .sat        (sat[l])
    );
  end

  // saturation count over the channels in use
  for (genvar l = 0; l < LANES; l++) begin : g_sat
    assign sat_counted[l] = sat[l] && (OUT_CH_W'(l) < stage_tag[STAGES].out_chans);
  end

  // adder tree
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      sat_tree[l] = OUT_CH_W'(sat_counted[l]);
    end
    for (int span = 1; span < LANES; span = span * 2) begin
      for (int l = 0; l + span < LANES; l = l + 2 * span) begin
        sat_tree[l] = sat_tree[l] + sat_tree[l+span];
      end
    end
    sat_total = sat_tree[0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.flush) begin
      ctl.sat_valid <= 1'b0;
      ctl.sat_layer <= '0;
      ctl.sat_count <= '0;
    end else begin
      ctl.sat_valid <= stage_valid[STAGES];
      ctl.sat_layer <= stage_tag[STAGES].layer;
      ctl.sat_count <= sat_total;
    end
  end

  // transposer and output buffer
  gw_post_obuf u_obuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (ctl.flush),
      .beat_valid    (stage_valid[STAGES-1]),
      .beat_tag      (stage_tag[STAGES-1]),
      .y             (y),
      .obuf          (obuf),
      .pslot_released(ctl.pslot_released),
      .row_done      (ctl.row_done)
  );

endmodule
