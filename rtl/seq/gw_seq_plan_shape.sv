module gw_seq_plan_shape
  import gw_pkg::*;
  import gw_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input plan_state_e state,
    input logic [PLAN_BIT_W-1:0] bitpos,
    input logic [PLAN_WIDE_W-1:0] mul_acc,
    // bottom and right padding are in the shape, and the tag and pitches are copied whole
    /* verilator lint_off UNUSEDSIGNAL */
    input desc_t desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic is_1x1,
    input logic is_dw,
    input logic block_mode,

    // shape fields and band rows, every other field zero
    output plan_t plan,
    output logic short_band,
    output logic tall_blocks,
    output logic [MAP_W-1:0] conv_rows
);

  localparam int WIDE_W = PLAN_WIDE_W;

  plan_t pl;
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
  logic [MAP_W-1:0] band_fit;

  assign plan = pl;
  assign short_band = fit < (desc.pool ? MAP_W'(2) : MAP_W'(1));

  // A 1x1 layer of one output group whose band is cut short by the store words of all its
  // channels takes channel blocks instead. Every line is still fetched once, and the taller
  // band saves a request per channel and a pass over the weights for every band dropped.
  // Such a layer is bound by its reads, so its first tile is read in full runs as well.
  assign tall_blocks = is_1x1 && !block_mode && pl.groups == GROUP_W'(1)
      && desc.in_channels > CH_W'(CHUNK_1X1) && band_fit < pl.calc_height
      && fit_pixels + WIDE_W'(pl.calc_width) <= WIDE_W'(ACC_PIXELS);

  // tile rows of a band, clipped to the map
  assign band_fit = desc.pool ? {fit[MAP_W-1:1], 1'b0} : fit;

  always_comb begin
    logic [MAP_W+1:0] span;
    span = is_1x1 ? (MAP_W + 2)'(band_fit) :
        ((MAP_W + 2)'(band_fit) << desc.stride2) + (MAP_W + 2)'(desc.stride2 ? 1 : 2);
    conv_rows = (!is_1x1 && span >= (MAP_W + 2)'(desc.in_height)) ? desc.in_height : MAP_W'(span);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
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
    end else begin
      case (state)
        P_BASIC: begin
          pl <= '0;
          pl.layer <= desc.layer;
          pl.kernel <= desc.kernel;
          pl.stride2 <= desc.stride2;
          pl.pool <= desc.pool;
          pl.pad_top <= desc.pad_top;
          pl.pad_left <= desc.pad_left;
          pl.zx <= desc.zx;
          pl.in_base <= desc.in_base;
          pl.in_ch_pitch <= desc.in_ch_pitch;
          pl.out_base <= desc.out_base;
          pl.out_row_pitch <= desc.out_row_pitch;
          pl.out_ch_pitch <= desc.out_ch_pitch;
          pl.wgt_base <= desc.wgt_base;
          pl.param_base <= desc.param_base;
          pl.in_width <= desc.in_width;
          pl.in_height <= desc.in_height;
          pl.in_channels <= desc.in_channels;
          pl.calc_width <= desc.pool ? (desc.out_width << 1) : desc.conv_width;
          pl.calc_height <= desc.pool ? (desc.out_height << 1) : desc.conv_height;
          pl.out_width <= desc.out_width;
          pl.line_words <= LINE_WORDS_W'(((MAP_W + 1)'(desc.in_width) + (MAP_W + 1)'(31)) >> 5);
          pl.out_words <= LINE_WORDS_W'(((MAP_W + 1)'(desc.out_width) + (MAP_W + 1)'(31)) >> 5);
          pl.groups <= is_dw ? GROUP_W'((desc.in_channels + CH_W'(LANES - 1)) >> GROUP_SHIFT) :
              GROUP_W'(desc.out_channels >> GROUP_SHIFT);
          pl.line_pitch <= (is_1x1 && desc.stride2) ? (desc.in_row_pitch << 1) : desc.in_row_pitch;
        end

        P_Q: begin
          q <= mul_acc;
          row_step <= is_1x1 ? mul_acc : (mul_acc << desc.stride2);
        end

        P_HQ: begin
          hq <= mul_acc;
          fit <= '0;
          fit_pixels <= '0;
          fit_words <= is_1x1 ? '0 : (desc.stride2 ? q : (q << 1));
          fit_rows <= is_1x1 ? '0 : (desc.stride2 ? WIDE_W'(1) : WIDE_W'(2));
        end

        // band rows: pixels fit the accumulators, the tile fits half the store
        P_ROW_TRY: begin
          try_value  <= fit | (MAP_W'(1) << bitpos);
          try_pixels <= fit_pixels + (WIDE_W'(pl.calc_width) << bitpos);
          try_words  <= fit_words + (row_step << bitpos);
          try_rows   <= fit_rows + ((is_1x1 ? WIDE_W'(1) : (WIDE_W'(1) << desc.stride2)) << bitpos);
        end

        P_ROW_CHECK: begin
          if (try_value <= pl.calc_height && (is_dw || try_pixels <= WIDE_W'(ACC_PIXELS))
              && ((!is_1x1 && try_rows >= WIDE_W'(desc.in_height)) ? hq : try_words)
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

        default: ;
      endcase
    end
  end

endmodule
