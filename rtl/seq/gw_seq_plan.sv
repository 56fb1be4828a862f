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

  localparam int WIDE_W = PLAN_WIDE_W;
  localparam int BIT_W = PLAN_BIT_W;

  plan_state_e state;
  plan_state_e ret;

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
  logic [MAP_W-1:0] rows_out;

  // step results
  plan_t shape_plan;
  logic short_band;
  logic tall_blocks;
  logic [MAP_W-1:0] conv_rows_needed;
  logic [MAP_W-1:0] even_fit;
  logic [ACT_AW-1:0] chan_stride;
  logic [CH_W-1:0] block_chans;
  logic [ACT_AW:0] tile_words;
  logic [ADDR_W-1:0] band_pitch;
  logic [ADDR_W-1:0] block_pitch;
  logic [RUN_W-1:0] run_rows;
  logic [RUN_W-1:0] first_run;
  logic [ACT_AW-1:0] first_run_words;
  logic [ADDR_W-1:0] first_run_pitch;
  logic [ADDR_W-1:0] run_pitch;
  logic [ACT_AW-1:0] run_words;
  logic [SLOT_ROWS_W-1:0] slot_rows;
  logic [OBUF_LAW:0] slot_words;
  logic [ADDR_W-1:0] band_out_pitch;
  logic [ADDR_W-1:0] slot_pitch;

  // byte ranges, worked out beside the tile plan
  logic ranges_start;
  logic ranges_done;

  logic handshake;
  logic alone;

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
          if (short_band || tall_blocks) begin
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
          mul_b <= CH_W'(even_fit) + 1'b1;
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

  assign is_1x1 = (d.kernel == KERNEL_1X1);
  assign is_dw = (d.kernel == KERNEL_DW3X3);

  // A 3x3 layer of one output group takes blocks of one group of channels. Its tiles are
  // fetched once either way, and a reader of a concatenated input can then compute the
  // blocks of finished producers while the last producer's rows are still being written.
  assign block_most = (!is_1x1 && !is_dw && d.out_channels == CH_W'(LANES)
      && d.in_channels > CH_W'(LANES)) ? CH_W'(LANES) : d.in_channels;
  assign rows_out = d.pool ? (pl.band_rows >> 1) : pl.band_rows;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d <= '0;
    end else if (state == P_IDLE && handshake && !take) begin
      d <= desc;
    end
  end

  // plan of the steps
  always_comb begin
    pl = shape_plan;
    pl.chan_stride = chan_stride;
    pl.block_chans = block_chans;
    pl.tile_words = tile_words;
    pl.band_pitch = band_pitch;
    pl.block_pitch = block_pitch;
    pl.run_rows = run_rows;
    pl.first_run = first_run;
    pl.first_run_words = first_run_words;
    pl.first_run_pitch = first_run_pitch;
    pl.run_pitch = run_pitch;
    pl.run_words = run_words;
    pl.slot_rows = slot_rows;
    pl.slot_words = slot_words;
    pl.band_out_pitch = band_out_pitch;
    pl.slot_pitch = slot_pitch;
  end

  // shape and band search
  gw_seq_plan_shape u_shape (
      .clk(clk),
      .rst_n(rst_n),
      .state(state),
      .bitpos(bitpos),
      .mul_acc(mul_acc),
      .desc(d),
      .is_1x1(is_1x1),
      .is_dw(is_dw),
      .block_mode(block_mode),
      .plan(shape_plan),
      .short_band(short_band),
      .tall_blocks(tall_blocks),
      .conv_rows(conv_rows_needed)
  );

  // channel blocks
  gw_seq_plan_block u_block (
      .clk(clk),
      .rst_n(rst_n),
      .state(state),
      .bitpos(bitpos),
      .mul_acc(mul_acc),
      .is_1x1(is_1x1),
      .is_dw(is_dw),
      .block_most(block_most),
      .chan_stride(chan_stride),
      .block_chans(block_chans)
  );

  // run, tile and slot sizing
  gw_seq_plan_run u_run (
      .clk(clk),
      .rst_n(rst_n),
      .state(state),
      .bitpos(bitpos),
      .mul_acc(mul_acc),
      .is_1x1(is_1x1),
      .whole_runs(whole_runs),
      .in_width(d.in_width),
      .out_width(d.out_width),
      .pad_top(d.pad_top),
      .line_words(shape_plan.line_words),
      .out_words(shape_plan.out_words),
      .rows_out(rows_out),
      .tile_words(tile_words),
      .band_pitch(band_pitch),
      .block_pitch(block_pitch),
      .run_rows(run_rows),
      .first_run(first_run),
      .first_run_words(first_run_words),
      .first_run_pitch(first_run_pitch),
      .run_pitch(run_pitch),
      .run_words(run_words),
      .slot_rows(slot_rows),
      .slot_words(slot_words),
      .band_out_pitch(band_out_pitch),
      .slot_pitch(slot_pitch),
      .fit(even_fit)
  );

endmodule
