module gw_nlu_eval
  import gw_pkg::*;
  import gw_nlu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    gw_nlu_eval_if.eval eval,
    gw_nlu_twrite_if.eval twrite,
    gw_nlu_recip_if.eval recip,
    gw_nlu_cmd_if.ctl ctl
);

  localparam int OFFSET_W = ACT_W + 1;
  localparam int SHIFT_W = $clog2(U_FRAC_W + 2);
  localparam int SHIFTED_W = PRODUCT_W + U_FRAC_W + 1;
  localparam logic [EXP_W-1:0] EXP_ONE = EXP_W'(1) << EXP_FRAC;
  localparam logic [TABLE_IDX_W-1:0] LAST_INDEX = TABLE_IDX_W'(TABLE_ENTRIES - 1);

  typedef struct packed {
    logic [TABLE_IDX_W-1:0] index;
    logic negative;
  } exp_tag_t;

  typedef struct packed {
    logic fill;
    logic set;
    logic [SLOT_W-1:0] slot;
    logic last;
    logic [TABLE_IDX_W-1:0] index;
    logic [EXP_W-1:0] num;
    logic negative;
  } recip_tag_t;

  logic pipe_rst_n;

  // fill request under way
  logic busy;
  logic issuing;
  logic [TABLE_IDX_W-1:0] issue_index;
  logic issue;
  logic turn;
  logic last_written;
  nlu_func_e func;
  logic pointwise;
  logic tanh;
  logic out16;
  logic [Q_W-1:0] q;
  logic [ACT_W-1:0] zx;
  logic [OUT_W-1:0] zy;
  logic [SCALE_M_W-1:0] m;
  logic [SHIFT_W-1:0] shift;
  logic [TSET_W-1:0] tset;

  // argument stages
  logic [OFFSET_W-1:0] diff;
  logic arg1_valid;
  logic [TABLE_IDX_W-1:0] arg1_index;
  logic arg1_negative;
  logic [TABLE_IDX_W-1:0] arg1_magnitude;
  logic arg2_valid;
  logic [TABLE_IDX_W-1:0] arg2_index;
  logic arg2_negative;
  logic [PRODUCT_W-1:0] arg2_product;
  logic [SHIFTED_W-1:0] shifted;
  logic arg3_valid;
  exp_tag_t arg3_tag;
  logic arg3_over;
  logic [U_W-1:0] arg3_u;

  // exponential
  logic exp_valid;
  exp_tag_t exp_tag;
  logic [EXP_W-1:0] exp_value;

  // numerator and denominator
  logic frac_valid;
  logic [TABLE_IDX_W-1:0] frac_index;
  logic [EXP_W-1:0] frac_num;
  logic [SUM_W-1:0] frac_sum;
  logic frac_negative;

  // reciprocal
  logic sum_take;
  logic div_in_valid;
  recip_tag_t div_in_tag;
  logic [SUM_W-1:0] div_in_sum;
  logic div_out_valid;
  recip_tag_t div_out_tag;
  logic [NORM_W-1:0] div_norm;
  logic [RECIP_W-1:0] div_recip;

  // ratio
  logic ratio_in_valid;
  logic ratio_out_valid;
  logic [TABLE_IDX_W-1:0] ratio_index[RATIO_STAGES+1];
  logic [OUT_W-1:0] ratio_code;
  logic ratio_sat;

  // flush clears every pipeline
  assign pipe_rst_n = rst_n && !ctl.flush;

  // fill requests
  assign eval.req_ready = !busy;
  assign pointwise = (func == FUNC_SIGMOID) || (func == FUNC_TANH);
  assign tanh = (func == FUNC_TANH);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      func <= FUNC_SIGMOID;
      tset <= '0;
    end else if (eval.req_valid && eval.req_ready) begin
      func  <= eval.req.func;
      out16 <= eval.req.out16;
      q     <= eval.req.q;
      zx    <= eval.req.zx;
      zy    <= eval.req.zy;
      m     <= eval.req.m;
      tset  <= eval.req.tset;
      if (eval.req.func == FUNC_TANH) begin
        shift <= SHIFT_W'(U_FRAC_W + 1) - SHIFT_W'(eval.req.k);
      end else begin
        shift <= SHIFT_W'(U_FRAC_W) - SHIFT_W'(eval.req.k);
      end
    end
  end

  // the pointwise path shares the reciprocal input with the sums, so it issues every other
  // cycle while sums wait, which leaves them every other slot once the earlier entries pass
  assign issue = issuing && (!pointwise || !recip.sum_valid || turn);
  assign last_written = twrite.valid && (twrite.index == LAST_INDEX);

  always_ff @(posedge clk) begin
    if (!pipe_rst_n) begin
      busy <= 1'b0;
      issuing <= 1'b0;
      issue_index <= '0;
      turn <= 1'b0;
      twrite.set_ready <= '0;
      eval.done <= 1'b0;
    end else begin
      turn <= !turn;
      eval.done <= last_written;
      if (eval.req_valid && eval.req_ready) begin
        busy <= 1'b1;
        issuing <= 1'b1;
        issue_index <= '0;
        twrite.set_ready[eval.req.tset] <= 1'b0;
      end else if (issue) begin
        issue_index <= issue_index + 1'b1;
        issuing <= (issue_index != LAST_INDEX);
      end
      if (last_written) begin
        busy <= 1'b0;
        twrite.set_ready[tset] <= 1'b1;
      end
    end
  end

  // code minus zero point, or the distance for softmax
  assign diff = OFFSET_W'($signed(issue_index)) - OFFSET_W'($signed(zx));

  always_ff @(posedge clk) begin
    if (!pipe_rst_n) begin
      arg1_valid <= 1'b0;
    end else begin
      arg1_valid <= issue;
    end
    arg1_index <= issue_index;
    if (!pointwise) begin
      arg1_negative  <= 1'b0;
      arg1_magnitude <= issue_index;
    end else if (diff[OFFSET_W-1]) begin
      arg1_negative  <= 1'b1;
      arg1_magnitude <= TABLE_IDX_W'(-diff);
    end else begin
      arg1_negative  <= 1'b0;
      arg1_magnitude <= TABLE_IDX_W'(diff);
    end
  end

  // scale
  always_ff @(posedge clk) begin
    if (!pipe_rst_n) begin
      arg2_valid <= 1'b0;
    end else begin
      arg2_valid <= arg1_valid;
    end
    arg2_index <= arg1_index;
    arg2_negative <= arg1_negative;
    arg2_product <= PRODUCT_W'(m) * PRODUCT_W'(arg1_magnitude);
  end

  // argument in units of 2^-31
  assign shifted = SHIFTED_W'(arg2_product) << shift;

  always_ff @(posedge clk) begin
    if (!pipe_rst_n) begin
      arg3_valid <= 1'b0;
    end else begin
      arg3_valid <= arg2_valid;
    end
    arg3_tag  <= '{index: arg2_index, negative: arg2_negative};
    arg3_over <= |shifted[SHIFTED_W-1:U_W];
    arg3_u    <= shifted[U_W-1:0];
  end

  gw_nlu_exp #(
      .TAG_W($bits(exp_tag_t))
  ) u_exp (
      .clk      (clk),
      .rst_n    (pipe_rst_n),
      .in_valid (arg3_valid),
      .in_tag   (arg3_tag),
      .u_over   (arg3_over),
      .u        (arg3_u),
      .out_valid(exp_valid),
      .out_tag  (exp_tag),
      .value    (exp_value)
  );

  // numerator and denominator of the pointwise functions
  always_ff @(posedge clk) begin
    if (!pipe_rst_n) begin
      frac_valid <= 1'b0;
    end else begin
      frac_valid <= exp_valid && pointwise;
    end
    frac_index <= exp_tag.index;
    frac_sum   <= SUM_W'(EXP_ONE) + SUM_W'(exp_value);
    if (tanh) begin
      frac_num <= EXP_ONE - exp_value;
      frac_negative <= exp_tag.negative;
    end else begin
      frac_num <= exp_tag.negative ? exp_value : EXP_ONE;
      frac_negative <= 1'b0;
    end
  end

  // the reciprocal input takes a fill entry when one arrives, otherwise a sum
  assign recip.sum_ready = !frac_valid;
  assign sum_take = recip.sum_valid && recip.sum_ready;
  assign div_in_valid = frac_valid || sum_take;

  always_comb begin
    div_in_tag = '{
        fill: frac_valid,
        set: recip.sum_set,
        slot: recip.sum_slot,
        last: recip.sum_last,
        index: frac_index,
        num: frac_num,
        negative: frac_negative
    };
    div_in_sum = frac_valid ? frac_sum : recip.sum;
  end

  gw_nlu_recip #(
      .TAG_W($bits(recip_tag_t))
  ) u_recip (
      .clk      (clk),
      .rst_n    (pipe_rst_n),
      .in_valid (div_in_valid),
      .in_tag   (div_in_tag),
      .sum      (div_in_sum),
      .out_valid(div_out_valid),
      .out_tag  (div_out_tag),
      .norm     (div_norm),
      .recip    (div_recip)
  );

  // reciprocals of the sums
  assign recip.res_valid = div_out_valid && !div_out_tag.fill;
  assign recip.res_set   = div_out_tag.set;
  assign recip.res_slot  = div_out_tag.slot;
  assign recip.res_last  = div_out_tag.last;
  assign recip.res_norm  = div_norm;
  assign recip.res_recip = div_recip;

  // output codes of the pointwise functions
  assign ratio_in_valid  = div_out_valid && div_out_tag.fill;
  assign ratio_index[0]  = div_out_tag.index;

  always_ff @(posedge clk) begin
    for (int s = 1; s <= RATIO_STAGES; s++) begin
      ratio_index[s] <= ratio_index[s-1];
    end
  end

  gw_nlu_ratio u_ratio (
      .clk      (clk),
      .rst_n    (pipe_rst_n),
      .in_valid (ratio_in_valid),
      .num      (div_out_tag.num),
      .num_neg  (div_out_tag.negative),
      .norm     (div_norm),
      .recip    (div_recip),
      .q        (q),
      .zy       (zy),
      .out16    (out16),
      .out_valid(ratio_out_valid),
      .code     (ratio_code),
      .sat      (ratio_sat)
  );

  // entry writes
  always_ff @(posedge clk) begin
    if (!pipe_rst_n) begin
      twrite.valid <= 1'b0;
    end else begin
      twrite.valid <= ratio_out_valid || (exp_valid && !pointwise);
    end
    twrite.tset <= tset;
    if (pointwise) begin
      twrite.index <= ratio_index[RATIO_STAGES];
      twrite.entry <= ENTRY_W'({ratio_sat, ratio_code});
    end else begin
      twrite.index <= exp_tag.index;
      twrite.entry <= exp_value;
    end
  end

endmodule
