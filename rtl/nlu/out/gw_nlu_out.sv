module gw_nlu_out
  import gw_pkg::*;
  import gw_nlu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    gw_nlu_beat_if.sink beat,
    gw_obuf_rd_if.post obuf,
    gw_nlu_retire_if.out retire,
    gw_nlu_cmd_if.ctl ctl
);

  localparam int CODE8_W = NLU_LANES * ACT_W;
  localparam int POP_W = $clog2(NLU_LANES + 1);

  typedef logic [NLU_LANES-1:0][OUT_W-1:0] lane_codes_t;

  // beat fields that travel beside the ratio pipeline
  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    nlu_pass_e pass;
    logic row_last;
    logic cmd_last;
    logic [OSLOT_W-1:0] oslot;
    logic out16;
  } beat_pos_t;

  typedef struct packed {
    beat_pos_t pos;
    logic [NLU_LANES-1:0] lane_valid;
  } beat_ctl_t;

  function automatic logic [POP_W-1:0] popcount(logic [NLU_LANES-1:0] bits);
    logic [POP_W-1:0] sum;
    sum = '0;
    for (int l = 0; l < NLU_LANES; l++) begin
      sum += POP_W'(bits[l]);
    end
    return sum;
  endfunction

  // ratio per lane
  logic [NLU_LANES-1:0] ratio_in_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // the delay line carries the beat's valid, so out_valid is left to the checker
  logic [NLU_LANES-1:0] ratio_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  lane_codes_t ratio_code;
  logic [NLU_LANES-1:0] ratio_sat;

  for (genvar l = 0; l < NLU_LANES; l++) begin : g_lane
    assign ratio_in_valid[l] = beat.valid && (beat.pass == PASS_OUT) && beat.lane_valid[l];

    gw_nlu_ratio u_ratio (
        .clk(clk),
        .rst_n(rst_n),
        .in_valid(ratio_in_valid[l]),
        .num(beat.entry[l]),
        .num_neg(1'b0),
        .norm(beat.norm[l]),
        .recip(beat.recip[l]),
        .q(beat.q),
        .zy(beat.zy),
        .out16(beat.out16),
        .out_valid(ratio_out_valid[l]),
        .code(ratio_code[l]),
        .sat(ratio_sat[l])
    );
  end

  // delay line beside the ratio
  logic [RATIO_STAGES-1:0] dly_valid;
  beat_ctl_t [RATIO_STAGES-1:0] dly_ctl;
  lane_codes_t [RATIO_STAGES-1:0] dly_code;
  logic [RATIO_STAGES-1:0][NLU_LANES-1:0] dly_sat;
  beat_ctl_t beat_ctl;

  always_comb begin
    beat_ctl.pos.layer = beat.layer;
    beat_ctl.pos.pass = beat.pass;
    beat_ctl.pos.row_last = beat.row_last;
    beat_ctl.pos.cmd_last = beat.cmd_last;
    beat_ctl.pos.oslot = beat.oslot;
    beat_ctl.pos.out16 = beat.out16;
    beat_ctl.lane_valid = beat.lane_valid;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.flush) begin
      dly_valid <= '0;
    end else begin
      dly_valid <= {dly_valid[RATIO_STAGES-2:0], beat.valid};
    end
  end

  always_ff @(posedge clk) begin
    if (beat.valid) begin
      dly_ctl[0] <= beat_ctl;
    end
    for (int s = 1; s < RATIO_STAGES; s++) begin
      if (dly_valid[s-1]) begin
        dly_ctl[s] <= dly_ctl[s-1];
      end
    end
  end

  // finished codes of ELEM beats
  always_ff @(posedge clk) begin
    if (beat.valid && (beat.pass == PASS_ELEM)) begin
      for (int l = 0; l < NLU_LANES; l++) begin
        dly_code[0][l] <= beat.entry[l][OUT_W-1:0];
        dly_sat[0][l]  <= beat.entry[l][ENTRY_SAT_BIT];
      end
    end
    for (int s = 1; s < RATIO_STAGES; s++) begin
      if (dly_valid[s-1] && (dly_ctl[s-1].pos.pass == PASS_ELEM)) begin
        dly_code[s] <= dly_code[s-1];
        dly_sat[s]  <= dly_sat[s-1];
      end
    end
  end

  // result stage
  logic tail_out;
  logic [NLU_LANES-1:0] tail_sat;
  logic res_valid;
  beat_pos_t res_ctl;
  lane_codes_t res_code;
  logic [POP_W-1:0] res_sat_count;

  assign tail_out = (dly_ctl[RATIO_STAGES-1].pos.pass == PASS_OUT);
  assign tail_sat = (tail_out ? ratio_sat : dly_sat[RATIO_STAGES-1])
      & dly_ctl[RATIO_STAGES-1].lane_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.flush) begin
      res_valid <= 1'b0;
    end else begin
      res_valid <= dly_valid[RATIO_STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    if (dly_valid[RATIO_STAGES-1]) begin
      res_ctl <= dly_ctl[RATIO_STAGES-1].pos;
      res_code <= tail_out ? ratio_code : dly_code[RATIO_STAGES-1];
      res_sat_count <= popcount(tail_sat);
    end
  end

  // packing state of the open command
  logic cmd_open;
  logic [LAYER_W-1:0] cmd_layer;
  logic [OBUF_LAW-1:0] word_addr;
  logic high_half;
  logic [SAT_COUNT_W-1:0] sat_count;
  logic [CODE8_W-1:0] low_codes;

  logic abandon;
  logic take;
  logic data_beat;
  logic [OBUF_LAW-1:0] base_addr;
  logic base_high;
  logic [SAT_COUNT_W-1:0] base_count;
  logic [SAT_COUNT_W-1:0] count_sum;
  logic word_write;
  logic [CODE8_W-1:0] codes8;
  logic [WORD_W-1:0] codes16;

  // a squash that catches a command part way leaves no last beat, so the state is dropped here
  assign abandon = cmd_open && ctl.squash[cmd_layer];
  assign take = res_valid && !ctl.squash[res_ctl.layer];
  assign data_beat = take && ((res_ctl.pass == PASS_ELEM) || (res_ctl.pass == PASS_OUT));

  assign base_addr = abandon ? '0 : word_addr;
  assign base_high = !abandon && high_half;
  assign base_count = abandon ? '0 : sat_count;
  assign count_sum = base_count + SAT_COUNT_W'(res_sat_count);
  assign word_write = data_beat && (res_ctl.out16 || base_high || res_ctl.row_last);

  for (genvar l = 0; l < NLU_LANES; l++) begin : g_pack
    assign codes8[l*ACT_W+:ACT_W]  = res_code[l][ACT_W-1:0];
    assign codes16[l*OUT_W+:OUT_W] = res_code[l];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.flush) begin
      cmd_open  <= 1'b0;
      cmd_layer <= '0;
      word_addr <= '0;
      high_half <= 1'b0;
      sat_count <= '0;
    end else if (take && res_ctl.cmd_last) begin
      cmd_open  <= 1'b0;
      word_addr <= '0;
      high_half <= 1'b0;
      sat_count <= '0;
    end else if (data_beat) begin
      cmd_open  <= 1'b1;
      cmd_layer <= res_ctl.layer;
      word_addr <= base_addr + OBUF_LAW'(word_write);
      high_half <= !res_ctl.out16 && !res_ctl.row_last && !base_high;
      sat_count <= count_sum;
    end else if (abandon) begin
      cmd_open  <= 1'b0;
      word_addr <= '0;
      high_half <= 1'b0;
      sat_count <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (data_beat && !base_high) begin
      low_codes <= codes8;
    end
  end

  // word write, where a row ending in a low beat repeats its codes in the unused high half
  logic wr_valid;
  logic [OSLOT_W-1:0] wr_bank;
  logic [OBUF_LAW-1:0] wr_addr;
  logic [WORD_W-1:0] wr_data;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.flush) begin
      wr_valid <= 1'b0;
    end else begin
      wr_valid <= word_write;
    end
  end

  always_ff @(posedge clk) begin
    if (word_write) begin
      wr_bank <= res_ctl.oslot;
      wr_addr <= base_addr;
      wr_data <= res_ctl.out16 ? codes16 : {codes8, base_high ? low_codes : codes8};
    end
  end

  gw_nlu_out_buf u_buf (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(wr_valid),
      .wr_bank(wr_bank),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .obuf(obuf)
  );

  // retirement, one cycle after the command's last word write
  logic ret_valid;
  logic [LAYER_W-1:0] ret_layer;
  nlu_pass_e ret_pass;
  logic [SAT_COUNT_W-1:0] ret_saturated;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.flush) begin
      ret_valid <= 1'b0;
      retire.valid <= 1'b0;
    end else begin
      ret_valid <= take && res_ctl.cmd_last;
      retire.valid <= ret_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (take && res_ctl.cmd_last) begin
      ret_layer <= res_ctl.layer;
      ret_pass <= res_ctl.pass;
      ret_saturated <= count_sum;
    end
    if (ret_valid) begin
      retire.layer <= ret_layer;
      retire.pass <= ret_pass;
      retire.saturated <= ret_saturated;
    end
  end

endmodule
