module gw_seq_plan_run
  import gw_pkg::*;
  import gw_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input plan_state_e state,
    input logic [PLAN_BIT_W-1:0] bitpos,
    input logic [PLAN_WIDE_W-1:0] mul_acc,
    input logic is_1x1,
    input logic whole_runs,
    input logic [MAP_W-1:0] in_width,
    input logic [MAP_W-1:0] out_width,
    input logic pad_top,
    input logic [LINE_WORDS_W-1:0] line_words,
    input logic [LINE_WORDS_W-1:0] out_words,
    input logic [MAP_W-1:0] rows_out,

    // tile, run and slot fields of the plan
    output logic [ACT_AW:0] tile_words,
    output logic [ADDR_W-1:0] band_pitch,
    output logic [ADDR_W-1:0] block_pitch,
    output logic [RUN_W-1:0] run_rows,
    output logic [RUN_W-1:0] first_run,
    output logic [ACT_AW-1:0] first_run_words,
    output logic [ADDR_W-1:0] first_run_pitch,
    output logic [ADDR_W-1:0] run_pitch,
    output logic [ACT_AW-1:0] run_words,
    output logic [SLOT_ROWS_W-1:0] slot_rows,
    output logic [OBUF_LAW:0] slot_words,
    output logic [ADDR_W-1:0] band_out_pitch,
    output logic [ADDR_W-1:0] slot_pitch,
    output logic [MAP_W-1:0] fit
);

  localparam int WIDE_W = PLAN_WIDE_W;

  // twice the old minimum, so that a slot channel fills one 64-beat write burst
  localparam int SLOT_BYTES_TARGET = 2 * SLOT_BYTES_MIN;

  logic [WIDE_W-1:0] fit_words;
  logic [MAP_W-1:0] try_value;
  logic [WIDE_W-1:0] try_words;
  logic [MAP_W-1:0] slot_cap;
  logic [MAP_W-1:0] slot_count;
  logic slot_fits;

  assign slot_fits = try_words <= WIDE_W'(OBUF_BANK_WORDS / 2) && try_value <= rows_out
      && try_value <= slot_cap;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tile_words <= '0;
      band_pitch <= '0;
      block_pitch <= '0;
      run_rows <= '0;
      first_run <= '0;
      first_run_words <= '0;
      first_run_pitch <= '0;
      run_pitch <= '0;
      run_words <= '0;
      slot_rows <= '0;
      slot_words <= '0;
      band_out_pitch <= '0;
      slot_pitch <= '0;
      fit <= '0;
      fit_words <= '0;
      try_value <= '0;
      try_words <= '0;
      slot_cap <= '0;
      slot_count <= '0;
    end else begin
      case (state)
        P_BASIC: begin
          tile_words <= '0;
          band_pitch <= '0;
          block_pitch <= '0;
          run_rows <= '0;
          first_run <= '0;
          first_run_words <= '0;
          first_run_pitch <= '0;
          run_pitch <= '0;
          run_words <= '0;
          slot_rows <= '0;
          slot_words <= '0;
          band_out_pitch <= '0;
          slot_pitch <= '0;
        end

        P_TS: begin
          tile_words <= (ACT_AW + 1)'(mul_acc);
        end

        P_BAND: begin
          band_pitch <= mul_acc;
        end

        // rows per run, at most RUN_BYTES_MAX and at least one row
        P_BLOCK: begin
          block_pitch <= mul_acc;
          fit <= '0;
          fit_words <= '0;
        end

        P_RUN_TRY: begin
          try_value <= fit | (MAP_W'(1) << bitpos);
          try_words <= fit_words + (WIDE_W'(in_width) << bitpos);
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
            run_rows <= full_run;
            first_run <= whole_runs ? full_run : is_1x1 ? RUN_W'(1) : RUN_W'(3) - RUN_W'(pad_top);
            first_run_words <= (is_1x1 ? '0 : ACT_AW'(line_words) << !pad_top)
                + ACT_AW'(line_words);
          end
        end

        P_FIRST: begin
          first_run_pitch <= mul_acc;
        end

        P_RUN: begin
          run_pitch <= mul_acc;
          if (whole_runs) begin
            first_run_pitch <= mul_acc;
          end
          fit <= '0;
          fit_words <= '0;
        end

        // output rows per slot, enough to reach SLOT_BYTES_TARGET and at most half a bank
        P_RUN_WORDS: begin
          run_words <= ACT_AW'(mul_acc);
          if (whole_runs) begin
            first_run_words <= ACT_AW'(mul_acc);
          end
          fit <= '0;
          fit_words <= '0;
        end

        P_BYTES_TRY: begin
          try_value <= fit | (MAP_W'(1) << bitpos);
          try_words <= fit_words + (WIDE_W'(out_width) << bitpos);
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
          try_words <= fit_words + (WIDE_W'(out_words) << bitpos);
        end

        P_SLOT_CHECK: begin
          logic [SLOT_ROWS_W-1:0] rows;
          rows = SLOT_ROWS_W'(fit);
          if (slot_fits) begin
            rows = SLOT_ROWS_W'(try_value);
            fit <= try_value;
            fit_words <= try_words;
          end
          if (bitpos == '0) begin
            slot_rows <= rows;
            slot_words <= slot_fits ? (OBUF_LAW + 1)'(try_words) : (OBUF_LAW + 1)'(fit_words);
            fit <= '0;
            fit_words <= '0;
          end
        end

        // slots of a band all but even, so that no short slot waits behind a full one
        P_COUNT_TRY: begin
          try_value <= fit | (MAP_W'(1) << bitpos);
          try_words <= fit_words + (WIDE_W'(slot_rows) << bitpos);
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
          slot_rows <= SLOT_ROWS_W'(fit + 1'b1);
        end

        P_SLOT_WORDS: begin
          slot_words <= (OBUF_LAW + 1)'(mul_acc);
        end

        P_BAND_OUT: begin
          band_out_pitch <= mul_acc;
        end

        P_SLOT: begin
          slot_pitch <= mul_acc;
        end

        default: ;
      endcase
    end
  end

endmodule
