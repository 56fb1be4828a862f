module gw_seq_plan
  import gw_pkg::*;
  import gw_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // descriptor pop
    input logic desc_valid,
    output logic desc_ready,
    input desc_t desc,
    input logic pop_enable,
    input logic take,
    output logic pop,
    output logic pop_cancel,
    output logic [LAYER_W-1:0] pop_layer,
    output logic [LAYER_W-1:0] next_layer,
    output logic busy,

    // plan and hazard bookkeeping
    input logic [PLANS-1:0] alloc,
    output logic alloc_valid,
    output logic [PLAN_W-1:0] alloc_plan,
    output logic [PLAN_W-1:0] plan_index,
    output logic publish,
    output logic record,
    output plan_t plan,
    output desc_t plan_desc,
    output logic [ADDR_W-1:0] in_hi,
    output logic [ADDR_W-1:0] wgt_hi,
    output logic [ADDR_W-1:0] param_hi,
    output logic [ADDR_W-1:0] out_hi,
    output logic check,
    input logic check_last
);

  typedef enum logic [5:0] {
    P_IDLE,
    P_BASIC,
    P_START,
    P_MUL,
    P_Q,
    P_HQ,
    P_ROW_TRY,
    P_ROW_CHECK,
    P_ROW_FIT,
    P_CS,
    P_UNIT,
    P_K_TRY,
    P_K_CHECK,
    P_K_FIT,
    P_K_MUL,
    P_TS,
    P_BAND,
    P_BLOCK,
    P_RUN_TRY,
    P_RUN_CHECK,
    P_FIRST,
    P_RUN,
    P_RUN_WORDS,
    P_BYTES_TRY,
    P_BYTES_CHECK,
    P_BYTES_DONE,
    P_SLOT_TRY,
    P_SLOT_CHECK,
    P_COUNT_TRY,
    P_COUNT_CHECK,
    P_EVEN_START,
    P_EVEN_TRY,
    P_EVEN_CHECK,
    P_EVEN_DONE,
    P_SLOT_WORDS,
    P_BAND_OUT,
    P_SLOT,
    P_EARLY,
    P_HAZARD,
    P_WRITE
  } state_e;

  localparam int WIDE_W = 32;
  localparam int BIT_W = 4;

  // twice the old minimum, so that a slot channel fills one 64-beat write burst
  localparam int SLOT_BYTES_TARGET = 2 * SLOT_BYTES_MIN;

  state_e state;
  state_e ret;

  // the tag goes back through the register block, and bottom and right padding are in the shape
  /* verilator lint_off UNUSEDSIGNAL */
  desc_t d;
  /* verilator lint_on UNUSEDSIGNAL */
  plan_t pl;
  logic [PLAN_W-1:0] idx;

  // sequential multiplier
  logic [WIDE_W-1:0] mul_a;
  logic [CH_W-1:0] mul_b;
  logic [WIDE_W-1:0] mul_acc;

  // search state
  logic [BIT_W-1:0] bitpos;
  logic block_mode;
  logic whole_runs;
  logic is_1x1;
  logic is_dw;
  logic [CH_W-1:0] block_most;
  logic [WIDE_W-1:0] q;
  logic [WIDE_W-1:0] hq;
  logic [WIDE_W-1:0] row_step;
  logic [MAP_W-1:0] fit;
  logic [WIDE_W-1:0] fit_pixels;
  logic [WIDE_W-1:0] fit_words;
  logic [WIDE_W-1:0] fit_rows;
  logic [MAP_W-1:0] try_value;
  logic [WIDE_W-1:0] try_pixels;
  logic [WIDE_W-1:0] try_words;
  logic [WIDE_W-1:0] try_rows;
  logic [WIDE_W-1:0] unit;
  logic [MAP_W-1:0] rows_out;
  logic [MAP_W-1:0] slot_cap;
  logic [MAP_W-1:0] slot_count;

  // byte ranges, worked out beside the tile plan
  logic ranges_start;
  logic ranges_done;

  logic handshake;
  logic alone;
  logic [MAP_W-1:0] conv_rows_needed;
  logic [MAP_W-1:0] band_fit;
  logic tall_blocks;

  assign desc_ready = take || (state == P_IDLE && pop_enable && !alloc[next_layer[PLAN_W-1:0]]);
  assign handshake = desc_valid && desc_ready;
  assign pop = handshake;
  assign pop_cancel = take;
  assign pop_layer = desc.layer;
  assign busy = (state != P_IDLE);
  assign alloc_valid = handshake && !take;
  assign alloc_plan = desc.layer[PLAN_W-1:0];
  assign plan_index = idx;
  assign record = (state == P_WRITE);
  assign check = (state == P_HAZARD);
  assign plan = pl;
  assign plan_desc = d;
  assign ranges_start = (state == P_BASIC);

  gw_seq_range u_range (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .start(ranges_start),
      .desc(d),
      .done(ranges_done),
      .in_hi(in_hi),
      .wgt_hi(wgt_hi),
      .param_hi(param_hi),
      .out_hi(out_hi)
  );

  // with no other layer in flight there is no hazard, so the walkers start before the ranges
  assign alone   = ((alloc & ~(PLANS'(1) << idx)) == '0);
  assign publish = (state == P_WRITE) || (state == P_EARLY && alone);

  // pop and allocation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_layer <= '0;
    end else if (handshake) begin
      next_layer <= desc.layer + 1'b1;
    end
  end

  // planner
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= P_IDLE;
      ret <= P_IDLE;
      idx <= '0;
      bitpos <= '0;
      block_mode <= 1'b0;
      whole_runs <= 1'b0;
      mul_a <= '0;
      mul_b <= '0;
      mul_acc <= '0;
    end else begin
      case (state)
        P_IDLE: begin
          if (handshake && !take) begin
            idx <= desc.layer[PLAN_W-1:0];
            block_mode <= 1'b0;
            whole_runs <= 1'b0;
            state <= P_BASIC;
          end
        end

        P_BASIC: begin
          state <= P_START;
        end

        P_START: begin
          mul_a <= WIDE_W'(is_dw ? CH_W'(CHUNK_DW) : d.in_channels);
          mul_b <= CH_W'(pl.line_words);
          mul_acc <= '0;
          ret <= P_Q;
          state <= P_MUL;
        end

        P_MUL: begin
          if (mul_b == '0) begin
            state <= ret;
          end else begin
            if (mul_b[0]) begin
              mul_acc <= mul_acc + mul_a;
            end
            mul_a <= mul_a << 1;
            mul_b <= mul_b >> 1;
          end
        end

        P_Q: begin
          mul_a <= mul_acc;
          mul_b <= CH_W'(d.in_height);
          mul_acc <= '0;
          ret <= P_HQ;
          state <= P_MUL;
        end

        P_HQ: begin
          bitpos <= BIT_W'(MAP_W - 1);
          state  <= P_ROW_TRY;
        end

        P_ROW_TRY: begin
          state <= P_ROW_CHECK;
        end

        P_ROW_CHECK: begin
          if (bitpos == '0) begin
            state <= P_ROW_FIT;
          end else begin
            bitpos <= bitpos - 1'b1;
            state  <= P_ROW_TRY;
          end
        end

        P_ROW_FIT: begin
          if (fit < (d.pool ? MAP_W'(2) : MAP_W'(1)) || tall_blocks) begin
            block_mode <= 1'b1;
            whole_runs <= tall_blocks;
            mul_a <= WIDE_W'(chunk_chans(d.kernel));
            mul_b <= CH_W'(pl.line_words);
            mul_acc <= '0;
            ret <= P_Q;
            state <= P_MUL;
          end else begin
            mul_a <= WIDE_W'(pl.line_words);
            mul_b <= CH_W'(conv_rows_needed);
            mul_acc <= '0;
            ret <= P_CS;
            state <= P_MUL;
          end
        end

        P_CS: begin
          if (block_mode) begin
            state <= P_UNIT;
          end else begin
            mul_a <= WIDE_W'(mul_acc);
            mul_b <= is_dw ? CH_W'(CHUNK_DW) : block_most;
            mul_acc <= '0;
            ret <= P_TS;
            state <= P_MUL;
          end
        end

        P_UNIT: begin
          bitpos <= BIT_W'(CH_W - 2);
          state  <= P_K_TRY;
        end

        P_K_TRY: begin
          state <= P_K_CHECK;
        end

        P_K_CHECK: begin
          if (bitpos == '0) begin
            state <= P_K_FIT;
          end else begin
            bitpos <= bitpos - 1'b1;
            state  <= P_K_TRY;
          end
        end

        P_K_FIT: begin
          state <= P_K_MUL;
        end

        P_K_MUL: begin
          mul_a <= WIDE_W'(pl.chan_stride);
          mul_b <= pl.block_chans;
          mul_acc <= '0;
          ret <= P_TS;
          state <= P_MUL;
        end

        P_TS: begin
          mul_a <= WIDE_W'(d.in_row_pitch) << d.stride2;
          mul_b <= CH_W'(pl.band_rows);
          mul_acc <= '0;
          ret <= P_BAND;
          state <= P_MUL;
        end

        P_BAND: begin
          mul_a <= d.in_ch_pitch;
          mul_b <= pl.block_chans;
          mul_acc <= '0;
          ret <= P_BLOCK;
          state <= P_MUL;
        end

        P_BLOCK: begin
          bitpos <= BIT_W'(RUN_W - 1);
          state  <= P_RUN_TRY;
        end

        P_RUN_TRY: begin
          state <= P_RUN_CHECK;
        end

        P_RUN_CHECK: begin
          if (bitpos == '0) begin
            mul_a <= pl.line_pitch;
            mul_b <= is_1x1 ? CH_W'(1) : CH_W'(3) - CH_W'(d.pad_top);
            mul_acc <= '0;
            ret <= P_FIRST;
            state <= P_MUL;
          end else begin
            bitpos <= bitpos - 1'b1;
            state  <= P_RUN_TRY;
          end
        end

        P_FIRST: begin
          mul_a <= pl.line_pitch;
          mul_b <= CH_W'(pl.run_rows);
          mul_acc <= '0;
          ret <= P_RUN;
          state <= P_MUL;
        end

        P_RUN: begin
          mul_a <= WIDE_W'(pl.line_words);
          mul_b <= CH_W'(pl.run_rows);
          mul_acc <= '0;
          ret <= P_RUN_WORDS;
          state <= P_MUL;
        end

        P_RUN_WORDS: begin
          bitpos <= BIT_W'(SLOT_ROWS_W - 1);
          state  <= P_BYTES_TRY;
        end

        P_BYTES_TRY: begin
          state <= P_BYTES_CHECK;
        end

        P_BYTES_CHECK: begin
          if (bitpos == '0) begin
            state <= P_BYTES_DONE;
          end else begin
            bitpos <= bitpos - 1'b1;
            state  <= P_BYTES_TRY;
          end
        end

        P_BYTES_DONE: begin
          bitpos <= BIT_W'(SLOT_ROWS_W - 1);
          state  <= P_SLOT_TRY;
        end

        P_SLOT_TRY: begin
          state <= P_SLOT_CHECK;
        end

        P_SLOT_CHECK: begin
          if (bitpos == '0) begin
            bitpos <= BIT_W'(MAP_W - 1);
            state  <= P_COUNT_TRY;
          end else begin
            bitpos <= bitpos - 1'b1;
            state  <= P_SLOT_TRY;
          end
        end

        P_COUNT_TRY: begin
          state <= P_COUNT_CHECK;
        end

        P_COUNT_CHECK: begin
          if (bitpos == '0) begin
            state <= P_EVEN_START;
          end else begin
            bitpos <= bitpos - 1'b1;
            state  <= P_COUNT_TRY;
          end
        end

        P_EVEN_START: begin
          bitpos <= BIT_W'(MAP_W - 1);
          state  <= P_EVEN_TRY;
        end

        P_EVEN_TRY: begin
          state <= P_EVEN_CHECK;
        end

        P_EVEN_CHECK: begin
          if (bitpos == '0) begin
            state <= P_EVEN_DONE;
          end else begin
            bitpos <= bitpos - 1'b1;
            state  <= P_EVEN_TRY;
          end
        end

        // the evened row count is written to the plan in this same cycle
        P_EVEN_DONE: begin
          mul_a <= WIDE_W'(pl.out_words);
          mul_b <= CH_W'(fit) + 1'b1;
          mul_acc <= '0;
          ret <= P_SLOT_WORDS;
          state <= P_MUL;
        end

        P_SLOT_WORDS: begin
          mul_a <= d.out_row_pitch;
          mul_b <= CH_W'(rows_out);
          mul_acc <= '0;
          ret <= P_BAND_OUT;
          state <= P_MUL;
        end

        P_BAND_OUT: begin
          mul_a <= d.out_row_pitch;
          mul_b <= CH_W'(pl.slot_rows);
          mul_acc <= '0;
          ret <= P_SLOT;
          state <= P_MUL;
        end

        P_SLOT: begin
          state <= P_EARLY;
        end

        P_EARLY: begin
          if (ranges_done) begin
            state <= P_HAZARD;
          end
        end

        P_HAZARD: begin
          if (check_last) begin
            state <= P_WRITE;
          end
        end

        P_WRITE: begin
          state <= P_IDLE;
        end

        default: state <= P_IDLE;
      endcase
    end
  end

  // plan fields and search registers, filled as the steps run
  assign is_1x1 = (d.kernel == KERNEL_1X1);
  assign is_dw = (d.kernel == KERNEL_DW3X3);

  // A 3x3 layer of one output group takes blocks of one group of channels. Its tiles are
  // fetched once either way, and a reader of a concatenated input can then compute the
  // blocks of finished producers while the last producer's rows are still being written.
  assign block_most = (!is_1x1 && !is_dw && d.out_channels == CH_W'(LANES)
      && d.in_channels > CH_W'(LANES)) ? CH_W'(LANES) : d.in_channels;
  assign rows_out = d.pool ? (pl.band_rows >> 1) : pl.band_rows;

  // A 1x1 layer of one output group whose band is cut short by the store words of all its
  // channels takes channel blocks instead. Every line is still fetched once, and the taller
  // band saves a request per channel and a pass over the weights for every band dropped.
  // Such a layer is bound by its reads, so its first tile is read in full runs as well.
  assign tall_blocks = is_1x1 && !block_mode && pl.groups == GROUP_W'(1)
      && d.in_channels > CH_W'(CHUNK_1X1) && band_fit < pl.calc_height
      && fit_pixels + WIDE_W'(pl.calc_width) <= WIDE_W'(ACC_PIXELS);

  // tile rows of a band, clipped to the map
  assign band_fit = d.pool ? {fit[MAP_W-1:1], 1'b0} : fit;

  always_comb begin
    logic [MAP_W+1:0] span;
    span = is_1x1 ? (MAP_W + 2)'(band_fit) :
        ((MAP_W + 2)'(band_fit) << d.stride2) + (MAP_W + 2)'(d.stride2 ? 1 : 2);
    conv_rows_needed = (!is_1x1 && span >= (MAP_W + 2)'(d.in_height)) ? d.in_height : MAP_W'(span);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d <= '0;
      pl <= '0;
      q <= '0;
      hq <= '0;
      row_step <= '0;
      fit <= '0;
      fit_pixels <= '0;
      fit_words <= '0;
      fit_rows <= '0;
      try_value <= '0;
      try_pixels <= '0;
      try_words <= '0;
      try_rows <= '0;
      unit <= '0;
      slot_cap <= '0;
      slot_count <= '0;
    end else begin
      case (state)
        P_IDLE: begin
          if (handshake && !take) begin
            d <= desc;
          end
        end

        P_BASIC: begin
          pl <= '0;
          pl.layer <= d.layer;
          pl.kernel <= d.kernel;
          pl.stride2 <= d.stride2;
          pl.pool <= d.pool;
          pl.pad_top <= d.pad_top;
          pl.pad_left <= d.pad_left;
          pl.zx <= d.zx;
          pl.in_base <= d.in_base;
          pl.in_ch_pitch <= d.in_ch_pitch;
          pl.out_base <= d.out_base;
          pl.out_row_pitch <= d.out_row_pitch;
          pl.out_ch_pitch <= d.out_ch_pitch;
          pl.wgt_base <= d.wgt_base;
          pl.param_base <= d.param_base;
          pl.in_width <= d.in_width;
          pl.in_height <= d.in_height;
          pl.in_channels <= d.in_channels;
          pl.calc_width <= d.pool ? (d.out_width << 1) : d.conv_width;
          pl.calc_height <= d.pool ? (d.out_height << 1) : d.conv_height;
          pl.out_width <= d.out_width;
          pl.line_words <= LINE_WORDS_W'(((MAP_W + 1)'(d.in_width) + (MAP_W + 1)'(31)) >> 5);
          pl.out_words <= LINE_WORDS_W'(((MAP_W + 1)'(d.out_width) + (MAP_W + 1)'(31)) >> 5);
          pl.groups <= is_dw ? GROUP_W'((d.in_channels + CH_W'(LANES - 1)) >> GROUP_SHIFT) : GROUP_W'(d.out_channels >> GROUP_SHIFT);
          pl.line_pitch <= (is_1x1 && d.stride2) ? (d.in_row_pitch << 1) : d.in_row_pitch;
        end

        P_Q: begin
          q <= mul_acc;
          row_step <= is_1x1 ? mul_acc : (mul_acc << d.stride2);
        end

        P_HQ: begin
          hq <= mul_acc;
          fit <= '0;
          fit_pixels <= '0;
          fit_words <= is_1x1 ? '0 : (d.stride2 ? q : (q << 1));
          fit_rows <= is_1x1 ? '0 : (d.stride2 ? WIDE_W'(1) : WIDE_W'(2));
        end

        // band rows: pixels fit the accumulators, the tile fits half the store
        P_ROW_TRY: begin
          try_value  <= fit | (MAP_W'(1) << bitpos);
          try_pixels <= fit_pixels + (WIDE_W'(pl.calc_width) << bitpos);
          try_words  <= fit_words + (row_step << bitpos);
          try_rows   <= fit_rows + ((is_1x1 ? WIDE_W'(1) : (WIDE_W'(1) << d.stride2)) << bitpos);
        end

        P_ROW_CHECK: begin
          if (try_value <= pl.calc_height && (is_dw || try_pixels <= WIDE_W'(ACC_PIXELS))
              && ((!is_1x1 && try_rows >= WIDE_W'(d.in_height)) ? hq : try_words)
              <= WIDE_W'(TILE_WORDS_MAX)) begin
            fit <= try_value;
            fit_pixels <= try_pixels;
            fit_words <= try_words;
            fit_rows <= try_rows;
          end
        end

        P_ROW_FIT: begin
          pl.band_rows <= band_fit;
        end

        // channel block, a multiple of the chunk
        P_CS: begin
          pl.chan_stride <= ACT_AW'(mul_acc);
          pl.block_chans <= is_dw ? CH_W'(CHUNK_DW) : block_most;
          unit <= is_1x1 ? ((mul_acc << 5) + (mul_acc << 2)) : (mul_acc << 2);
        end

        P_UNIT: begin
          fit <= '0;
          fit_words <= '0;
        end

        P_K_TRY: begin
          try_value <= fit | (MAP_W'(1) << bitpos);
          try_words <= fit_words + (unit << bitpos);
        end

        P_K_CHECK: begin
          if (try_words <= WIDE_W'(TILE_WORDS_MAX)) begin
            fit <= try_value;
            fit_words <= try_words;
          end
        end

        P_K_FIT: begin
          logic [WIDE_W-1:0] chans;
          chans = is_1x1 ? ((WIDE_W'(fit) << 5) + (WIDE_W'(fit) << 2)) : (WIDE_W'(fit) << 2);
          pl.block_chans <= (chans >= WIDE_W'(block_most)) ? block_most : CH_W'(chans);
        end

        P_TS: begin
          pl.tile_words <= (ACT_AW + 1)'(mul_acc);
        end

        P_BAND: begin
          pl.band_pitch <= mul_acc;
        end

        // rows per run, at most RUN_BYTES_MAX and at least one row
        P_BLOCK: begin
          pl.block_pitch <= mul_acc;
          fit <= '0;
          fit_words <= '0;
        end

        P_RUN_TRY: begin
          try_value <= fit | (MAP_W'(1) << bitpos);
          try_words <= fit_words + (WIDE_W'(d.in_width) << bitpos);
        end

        P_RUN_CHECK: begin
          logic [MAP_W-1:0] run;
          logic [RUN_W-1:0] full_run;
          run = fit;
          if (try_words <= WIDE_W'(RUN_BYTES_MAX)) begin
            run = try_value;
            fit <= try_value;
            fit_words <= try_words;
          end
          full_run = (run == '0) ? RUN_W'(1) : RUN_W'(run);
          if (bitpos == '0) begin
            pl.run_rows <= full_run;
            pl.first_run <= whole_runs ? full_run :
                is_1x1 ? RUN_W'(1) : RUN_W'(3) - RUN_W'(d.pad_top);
            pl.first_run_words <= (is_1x1 ? '0 : ACT_AW'(pl.line_words) << !d.pad_top)
                + ACT_AW'(pl.line_words);
          end
        end

        P_FIRST: begin
          pl.first_run_pitch <= mul_acc;
        end

        // output rows per slot, at most half a bank
        P_RUN: begin
          pl.run_pitch <= mul_acc;
          if (whole_runs) begin
            pl.first_run_pitch <= mul_acc;
          end
          fit <= '0;
          fit_words <= '0;
        end

        // output rows per slot, enough to reach SLOT_BYTES_TARGET and at most half a bank
        P_RUN_WORDS: begin
          pl.run_words <= ACT_AW'(mul_acc);
          if (whole_runs) begin
            pl.first_run_words <= ACT_AW'(mul_acc);
          end
          fit <= '0;
          fit_words <= '0;
        end

        P_BYTES_TRY: begin
          try_value <= fit | (MAP_W'(1) << bitpos);
          try_words <= fit_words + (WIDE_W'(d.out_width) << bitpos);
        end

        P_BYTES_CHECK: begin
          if (try_words < WIDE_W'(SLOT_BYTES_TARGET)) begin
            fit <= try_value;
            fit_words <= try_words;
          end
        end

        P_BYTES_DONE: begin
          slot_cap <= (fit >= MAP_W'((1 << SLOT_ROWS_W) - 1)) ? MAP_W'((1 << SLOT_ROWS_W) - 1) :
              fit + 1'b1;
          fit <= '0;
          fit_words <= '0;
        end

        P_SLOT_TRY: begin
          try_value <= fit | (MAP_W'(1) << bitpos);
          try_words <= fit_words + (WIDE_W'(pl.out_words) << bitpos);
        end

        P_SLOT_CHECK: begin
          logic [SLOT_ROWS_W-1:0] rows;
          rows = SLOT_ROWS_W'(fit);
          if (try_words <= WIDE_W'(OBUF_BANK_WORDS / 2) && try_value <= rows_out
              && try_value <= slot_cap) begin
            rows = SLOT_ROWS_W'(try_value);
            fit <= try_value;
            fit_words <= try_words;
          end
          if (bitpos == '0) begin
            pl.slot_rows <= rows;
            pl.slot_words <= (try_words <= WIDE_W'(OBUF_BANK_WORDS / 2) && try_value <= rows_out
                && try_value <= slot_cap) ?
                (OBUF_LAW + 1)'(try_words) : (OBUF_LAW + 1)'(fit_words);
            fit <= '0;
            fit_words <= '0;
          end
        end

        // slots of a band all but even, so that no short slot waits behind a full one
        P_COUNT_TRY: begin
          try_value <= fit | (MAP_W'(1) << bitpos);
          try_words <= fit_words + (WIDE_W'(pl.slot_rows) << bitpos);
        end

        P_COUNT_CHECK: begin
          if (try_words < WIDE_W'(rows_out)) begin
            fit <= try_value;
            fit_words <= try_words;
          end
        end

        P_EVEN_START: begin
          slot_count <= fit + 1'b1;
          fit <= '0;
          fit_words <= '0;
        end

        P_EVEN_TRY: begin
          try_value <= fit | (MAP_W'(1) << bitpos);
          try_words <= fit_words + (WIDE_W'(slot_count) << bitpos);
        end

        P_EVEN_CHECK: begin
          if (try_words < WIDE_W'(rows_out)) begin
            fit <= try_value;
            fit_words <= try_words;
          end
        end

        P_EVEN_DONE: begin
          pl.slot_rows <= SLOT_ROWS_W'(fit + 1'b1);
        end

        P_SLOT_WORDS: begin
          pl.slot_words <= (OBUF_LAW + 1)'(mul_acc);
        end

        P_BAND_OUT: begin
          pl.band_out_pitch <= mul_acc;
        end

        // byte ranges
        P_SLOT: begin
          pl.slot_pitch <= mul_acc;
        end

        default: ;
      endcase
    end
  end

endmodule
