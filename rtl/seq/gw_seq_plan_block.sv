module gw_seq_plan_block
  import gw_pkg::*;
  import gw_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input plan_state_e state,
    input logic [PLAN_BIT_W-1:0] bitpos,
    input logic [PLAN_WIDE_W-1:0] mul_acc,
    input logic is_1x1,
    input logic is_dw,
    input logic [CH_W-1:0] block_most,

    output logic [ACT_AW-1:0] chan_stride,
    output logic [  CH_W-1:0] block_chans
);

  localparam int WIDE_W = PLAN_WIDE_W;

  logic [WIDE_W-1:0] unit;
  logic [ MAP_W-1:0] fit;
  logic [WIDE_W-1:0] fit_words;
  logic [ MAP_W-1:0] try_value;
  logic [WIDE_W-1:0] try_words;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan_stride <= '0;
      block_chans <= '0;
      unit <= '0;
      fit <= '0;
      fit_words <= '0;
      try_value <= '0;
      try_words <= '0;
    end else begin
      case (state)
        P_BASIC: begin
          chan_stride <= '0;
          block_chans <= '0;
        end

        // channel block, a multiple of the chunk
        P_CS: begin
          chan_stride <= ACT_AW'(mul_acc);
          block_chans <= is_dw ? CH_W'(CHUNK_DW) : block_most;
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
          block_chans <= (chans >= WIDE_W'(block_most)) ? block_most : CH_W'(chans);
        end

        default: ;
      endcase
    end
  end

endmodule
