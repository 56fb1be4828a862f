module gw_nlu_out_chk
  import gw_pkg::*;
  import gw_nlu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [QUEUE_DEPTH-1:0] squash,

    input logic beat_valid,
    input logic [LAYER_W-1:0] beat_layer,
    input nlu_pass_e beat_pass,
    input logic [NLU_LANES-1:0] beat_lane_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the saturation flags of ELEM entries are counted here
    input logic [NLU_LANES-1:0][ENTRY_W-1:0] beat_entry,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic beat_row_last,
    input logic beat_cmd_last,
    input logic [OSLOT_W-1:0] beat_oslot,
    input logic beat_out16,

    input logic [NLU_LANES-1:0] ratio_in_valid,
    input logic [NLU_LANES-1:0] ratio_out_valid,
    input logic [NLU_LANES-1:0] ratio_sat,

    input logic pack_data,
    input logic pack_last,
    input logic pack_abandon,
    input logic [OSLOT_W-1:0] pack_oslot,
    input logic word_write,

    input logic wr_valid,
    input logic [OSLOT_W-1:0] wr_bank,
    input logic [OBUF_LAW-1:0] wr_addr,
    input logic [WORD_W-1:0] wr_data,

    input logic req_valid,
    input logic req_ready,
    input logic [OBUF_AW-1:0] req_addr,
    input logic rsp_valid,
    input logic [WORD_W-1:0] rsp_data,

    input logic retire_valid,
    input logic [LAYER_W-1:0] retire_layer,
    input nlu_pass_e retire_pass,
    input logic [SAT_COUNT_W-1:0] retire_saturated
);

  localparam int BANK_W = OBUF_AW - OBUF_LAW;
  localparam int RSP_LATENCY = 2;
  localparam int RETIRE_LATENCY = RATIO_STAGES + 3;
  localparam int POP_W = $clog2(NLU_LANES + 1);
  localparam int WORDS_W = OBUF_LAW + 1;

  default clocking cb @(posedge clk);
  endclocking

  // $past reaches back a whole pipeline, so history counts only once that much has passed
  logic [RETIRE_LATENCY:0] settled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= '0;
    end else begin
      settled <= {settled[RETIRE_LATENCY-1:0], 1'b1};
    end
  end

  default disable iff (!rst_n || !settled[RETIRE_LATENCY]);

  function automatic logic [POP_W-1:0] popcount(logic [NLU_LANES-1:0] bits);
    logic [POP_W-1:0] sum;
    sum = '0;
    for (int l = 0; l < NLU_LANES; l++) begin
      sum += POP_W'(bits[l]);
    end
    return sum;
  endfunction

  logic beat_data;
  logic [NLU_LANES-1:0] elem_sat;

  assign beat_data = (beat_pass == PASS_ELEM) || (beat_pass == PASS_OUT);

  for (genvar l = 0; l < NLU_LANES; l++) begin : g_elem
    assign elem_sat[l] = beat_entry[l][ENTRY_SAT_BIT] && beat_lane_valid[l];
  end

  // beat shape
  assert property (beat_valid && !beat_data |-> beat_lane_valid == '0 && beat_cmd_last);
  assert property (beat_valid && beat_data |-> beat_lane_valid != '0
                   && (beat_lane_valid & (beat_lane_valid + 1'b1)) == '0);
  assert property (beat_valid && beat_data && !beat_row_last |-> beat_lane_valid == '1);
  assert property (beat_valid && beat_cmd_last |-> beat_row_last || !beat_data);

  // a command keeps its layer, pass, slot and format
  logic in_open;
  logic [LAYER_W-1:0] in_layer;
  nlu_pass_e in_pass;
  logic [OSLOT_W-1:0] in_oslot;
  logic in_out16;
  logic in_live;

  assign in_live = in_open && !squash[in_layer];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      in_open <= 1'b0;
    end else if (beat_valid) begin
      in_open <= !beat_cmd_last;
    end else if (!in_live) begin
      in_open <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_valid) begin
      in_layer <= beat_layer;
      in_pass  <= beat_pass;
      in_oslot <= beat_oslot;
      in_out16 <= beat_out16;
    end
  end

  assert property (beat_valid && in_live |-> beat_layer == in_layer && beat_pass == in_pass
                   && beat_oslot == in_oslot && beat_out16 == in_out16);

  // ratio latency
  assert property (disable iff (!rst_n || !settled[RATIO_STAGES]) ratio_out_valid == $past(
      ratio_in_valid, RATIO_STAGES
  ));

  // expected retirements, with saturation counted at the ratio outputs
  logic [RETIRE_LATENCY-1:0] exp_valid;
  logic [RETIRE_LATENCY-1:0] exp_last;
  logic [RETIRE_LATENCY-1:0] exp_gone;
  logic [RETIRE_LATENCY-1:0][LAYER_W-1:0] exp_layer;
  nlu_pass_e [RETIRE_LATENCY-1:0] exp_pass;
  logic [RETIRE_LATENCY-1:0][POP_W-1:0] exp_pop;
  logic [RETIRE_LATENCY-1:0][SAT_COUNT_W-1:0] exp_total;
  logic [SAT_COUNT_W-1:0] run_total;
  logic run_open;
  logic [LAYER_W-1:0] run_layer;
  logic [POP_W-1:0] tail_pop;
  logic [SAT_COUNT_W-1:0] tail_total;

  localparam int TAIL = RATIO_STAGES - 1;

  assign tail_pop = (exp_pass[TAIL] == PASS_OUT) ? popcount(
      ratio_sat & ratio_out_valid
  ) : exp_pop[TAIL];
  assign tail_total = ((run_open && !squash[run_layer]) ? run_total : '0) + SAT_COUNT_W'(tail_pop);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      exp_valid <= '0;
      run_open  <= 1'b0;
      run_total <= '0;
    end else begin
      exp_valid <= {exp_valid[RETIRE_LATENCY-2:0], beat_valid};
      if (exp_valid[TAIL]) begin
        run_open  <= !exp_last[TAIL];
        run_total <= tail_total;
      end else if (run_open && squash[run_layer]) begin
        run_open  <= 1'b0;
        run_total <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    exp_last[0]  <= beat_cmd_last;
    exp_layer[0] <= beat_layer;
    exp_pass[0]  <= beat_pass;
    exp_pop[0]   <= (beat_pass == PASS_ELEM) ? popcount(elem_sat) : '0;
    exp_gone[0]  <= squash[beat_layer];
    for (int s = 1; s < RETIRE_LATENCY; s++) begin
      exp_last[s]  <= exp_last[s-1];
      exp_layer[s] <= exp_layer[s-1];
      exp_pass[s]  <= exp_pass[s-1];
      exp_pop[s]   <= exp_pop[s-1];
      exp_gone[s]  <= exp_gone[s-1] || squash[exp_layer[s-1]];
    end
    exp_total[TAIL+1] <= tail_total;
    for (int s = TAIL + 2; s < RETIRE_LATENCY; s++) begin
      exp_total[s] <= exp_total[s-1];
    end
    if (exp_valid[TAIL]) begin
      run_layer <= exp_layer[TAIL];
    end
  end

  localparam int LAST = RETIRE_LATENCY - 1;

  assert property (retire_valid |-> exp_valid[LAST] && exp_last[LAST]
                   && retire_layer == exp_layer[LAST] && retire_pass == exp_pass[LAST]);
  assert property (exp_valid[LAST] && exp_last[LAST] && !exp_gone[LAST] && !squash[exp_layer[LAST]]
                   |-> retire_valid);
  assert property (retire_valid && !exp_gone[LAST] |-> retire_saturated == exp_total[LAST]);
  assert property (retire_valid && (retire_pass == PASS_MAX || retire_pass == PASS_SUM)
                   |-> retire_saturated == '0);

  // words of a command stay inside its slot
  logic [WORDS_W-1:0] cmd_words;
  logic [WORDS_W-1:0] base_words;

  assign base_words = pack_abandon ? '0 : cmd_words;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      cmd_words <= '0;
    end else if (pack_last) begin
      cmd_words <= '0;
    end else if (pack_data) begin
      cmd_words <= base_words + WORDS_W'(word_write);
    end else if (pack_abandon) begin
      cmd_words <= '0;
    end
  end

  assert property (word_write |-> 32'(base_words) < OSLOT_WORDS);
  assert property (wr_valid |-> wr_addr == $past(base_words[OBUF_LAW-1:0]));

  // a bank is not read from a command's first beat to its retirement
  logic [OSLOTS-1:0] filling;
  logic [RSP_LATENCY-1:0] closing;
  logic [RSP_LATENCY-1:0][OSLOT_W-1:0] closing_bank;
  logic [OSLOT_W-1:0] open_bank;
  logic [BANK_W-1:0] req_bank;
  logic req_take;

  assign req_bank = req_addr[OBUF_AW-1:OBUF_LAW];
  assign req_take = req_valid && req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      filling <= '0;
      closing <= '0;
    end else begin
      closing <= {closing[RSP_LATENCY-2:0], pack_last && pack_data};
      for (int b = 0; b < OSLOTS; b++) begin
        if (pack_data && (pack_oslot == OSLOT_W'(b))) begin
          filling[b] <= 1'b1;
        end else if (closing[RSP_LATENCY-1] && (closing_bank[RSP_LATENCY-1] == OSLOT_W'(b))) begin
          filling[b] <= 1'b0;
        end else if (pack_abandon && (open_bank == OSLOT_W'(b))) begin
          filling[b] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    closing_bank <= {closing_bank[RSP_LATENCY-2:0], pack_oslot};
    if (pack_data) begin
      open_bank <= pack_oslot;
    end
  end

  assert property (req_valid |-> 32'(req_bank) < OSLOTS);
  assert property (req_take |-> !filling[OSLOT_W'(req_bank)]);
  assert property (disable iff (!rst_n) wr_valid && req_take |-> wr_bank != OSLOT_W'(req_bank));

  // responses in request order, and each the word last written at its address
  logic [WORD_W-1:0] shadow[OSLOTS][OSLOT_WORDS];
  logic [WORD_W-1:0] shadow_word;

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      shadow[wr_bank][wr_addr] <= wr_data;
    end
    if (req_take) begin
      shadow_word <= shadow[OSLOT_W'(req_bank)][req_addr[OBUF_LAW-1:0]];
    end
  end

  assert property (disable iff (!rst_n || !settled[RSP_LATENCY]) rsp_valid == $past(
      req_take, RSP_LATENCY
  ));
  assert property (disable iff (!rst_n || !settled[RSP_LATENCY]) rsp_valid |-> rsp_data == $past(
      shadow_word
  ));

  // quiet in reset once its first edge has passed, where the history is set at time zero because
  // flops start unknown and the first edge has no earlier reset to refer to
  logic reset_held;

  initial reset_held = 1'b0;

  always @(posedge clk) begin
    reset_held <= !rst_n;
  end

  assert property (disable iff (1'b0) !rst_n && reset_held |-> !retire_valid && !rsp_valid
                   && !wr_valid && !req_ready);
  assert property (disable iff (!rst_n) $past(flush) |-> !retire_valid && !wr_valid);

endmodule

bind gw_nlu_out gw_nlu_out_chk u_gw_nlu_out_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(ctl.flush),
    .squash(ctl.squash),
    .beat_valid(beat.valid),
    .beat_layer(beat.layer),
    .beat_pass(beat.pass),
    .beat_lane_valid(beat.lane_valid),
    .beat_entry(beat.entry),
    .beat_row_last(beat.row_last),
    .beat_cmd_last(beat.cmd_last),
    .beat_oslot(beat.oslot),
    .beat_out16(beat.out16),
    .ratio_in_valid(ratio_in_valid),
    .ratio_out_valid(ratio_out_valid),
    .ratio_sat(ratio_sat),
    .pack_data(data_beat),
    .pack_last(take && res_ctl.cmd_last),
    .pack_abandon(abandon),
    .pack_oslot(res_ctl.oslot),
    .word_write(word_write),
    .wr_valid(wr_valid),
    .wr_bank(wr_bank),
    .wr_addr(wr_addr),
    .wr_data(wr_data),
    .req_valid(obuf.req_valid),
    .req_ready(obuf.req_ready),
    .req_addr(obuf.req_addr),
    .rsp_valid(obuf.rsp_valid),
    .rsp_data(obuf.rsp_data),
    .retire_valid(retire.valid),
    .retire_layer(retire.layer),
    .retire_pass(retire.pass),
    .retire_saturated(retire.saturated)
);
