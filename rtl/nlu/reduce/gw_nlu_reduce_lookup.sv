module gw_nlu_reduce_lookup
  import gw_pkg::*;
  import gw_nlu_pkg::*;
  import gw_nlu_reduce_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [QUEUE_DEPTH-1:0] squash,

    // stage 1, with the slot maxima and reciprocals read
    input logic s1_valid,
    input reduce_info_t s1_info,
    input logic [NLU_LANES-1:0][ACT_W-1:0] s1_code,
    input logic [BANKS-1:0][ACT_W-1:0] s1_old,
    input logic [ACT_W-1:0] s1_old_sel,
    input logic [BANKS-1:0][RECIP_ENTRY_W-1:0] recip_rdata,

    // table read ports
    output logic lookup_valid,
    output logic [TSET_W-1:0] lookup_tset,
    output logic [NLU_LANES-1:0][TABLE_IDX_W-1:0] lookup_index,
    input logic [NLU_LANES-1:0][ENTRY_W-1:0] lookup_entry,

    // output beat
    output logic beat_valid,
    output logic [LAYER_W-1:0] beat_layer,
    output nlu_pass_e beat_pass,
    output logic [NLU_LANES-1:0] beat_lane_valid,
    output logic [NLU_LANES-1:0][ENTRY_W-1:0] beat_entry,
    output logic [NLU_LANES-1:0][NORM_W-1:0] beat_norm,
    output logic [NLU_LANES-1:0][RECIP_W-1:0] beat_recip,
    output logic beat_row_last,
    output logic beat_cmd_last,
    output logic [OSLOT_W-1:0] beat_oslot,
    output logic beat_out16,
    output logic [Q_W-1:0] beat_q,
    output logic [OUT_W-1:0] beat_zy,

    // looked-up SUM beats
    output logic sum_valid,
    output sum_info_t sum_info
);

  // table index: the distance from the slot maximum, or the code itself
  logic [LANE_IDX_W-1:0] s1_sel;
  logic [NLU_LANES-1:0][TABLE_IDX_W-1:0] s1_index;
  logic [NLU_LANES-1:0][RECIP_ENTRY_W-1:0] s1_recip;

  assign s1_sel = s1_info.slot[LANE_IDX_W-1:0];

  always_comb begin
    for (int lane = 0; lane < NLU_LANES; lane++) begin
      if (s1_info.pass == PASS_ELEM) begin
        s1_index[lane] = s1_code[lane];
      end else if (s1_info.per_lane) begin
        s1_index[lane] = s1_old[lane] - s1_code[lane];
      end else begin
        s1_index[lane] = s1_old_sel - s1_code[lane];
      end
      s1_recip[lane] = s1_info.per_lane ? recip_rdata[lane] : recip_rdata[s1_sel];
    end
  end

  // stage 2: table lookup
  logic s2_valid;
  reduce_info_t s2_info;
  logic [NLU_LANES-1:0][TABLE_IDX_W-1:0] s2_index;
  logic [NLU_LANES-1:0][RECIP_ENTRY_W-1:0] s2_recip;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_info  <= s1_info;
      s2_index <= s1_index;
      s2_recip <= s1_recip;
    end
  end

  // beats of a squashed layer skip the read, since gw_nlu_out drops them
  assign lookup_valid = s2_valid && (s2_info.pass != PASS_MAX) && !squash[s2_info.layer];
  assign lookup_tset  = s2_info.tset;
  assign lookup_index = s2_index;

  // stage 3: entries back from the table
  logic s3_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // the table set is spent at the lookup
  reduce_info_t s3_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NLU_LANES-1:0][RECIP_ENTRY_W-1:0] s3_recip;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_info  <= s2_info;
      s3_recip <= s2_recip;
    end
  end

  assign sum_valid = s3_valid && (s3_info.pass == PASS_SUM);
  assign sum_info.per_lane = s3_info.per_lane;
  assign sum_info.lane_valid = s3_info.lane_valid;
  assign sum_info.set = s3_info.sset;
  assign sum_info.slot = s3_info.slot;
  assign sum_info.stream = s3_info.cmd_last && s3_info.group_last;
  assign sum_info.group_slots = s3_info.group_slots;

  // output beat: MAX and SUM commands leave only as their empty last beat
  logic s3_lanes_out;

  assign s3_lanes_out = (s3_info.pass == PASS_ELEM) || (s3_info.pass == PASS_OUT);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      beat_valid <= 1'b0;
    end else begin
      beat_valid <= s3_valid && (s3_lanes_out || s3_info.cmd_last);
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      beat_layer <= s3_info.layer;
      beat_pass <= s3_info.pass;
      beat_lane_valid <= s3_lanes_out ? s3_info.lane_valid : '0;
      beat_entry <= lookup_entry;
      for (int lane = 0; lane < NLU_LANES; lane++) begin
        beat_norm[lane]  <= s3_recip[lane][RECIP_ENTRY_W-1:RECIP_W];
        beat_recip[lane] <= s3_recip[lane][RECIP_W-1:0];
      end
      beat_row_last <= s3_info.row_last;
      beat_cmd_last <= s3_info.cmd_last;
      beat_oslot <= s3_info.oslot;
      beat_out16 <= s3_info.out16;
      beat_q <= s3_info.q;
      beat_zy <= s3_info.zy;
    end
  end

endmodule
