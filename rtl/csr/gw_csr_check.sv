module gw_csr_check
  import gw_pkg::*;
#(
    parameter int CHECK_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic start,

    // staging registers
    input logic [ADDR_W-1:0] in_base,
    input logic [ADDR_W-1:0] out_base,
    input logic [ADDR_W-1:0] wgt_base,
    input logic [ADDR_W-1:0] param_base,
    input logic [ADDR_W-1:0] in_row_pitch,
    input logic [ADDR_W-1:0] in_ch_pitch,
    input logic [ADDR_W-1:0] out_row_pitch,
    input logic [ADDR_W-1:0] out_ch_pitch,
    input logic [APB_DATA_W-1:0] shape,
    input logic [APB_DATA_W-1:0] channels,
    input logic [APB_DATA_W-1:0] mode,
    input logic [APB_DATA_W-1:0] tag,

    // result, held until the next start
    output logic done,
    output logic [CHECK_W-1:0] code,
    output desc_t staged
);

  // check codes owned by this unit
  localparam logic [CHECK_W-1:0] CHECK_PASS = CHECK_W'(0);
  localparam logic [CHECK_W-1:0] CHECK_RESERVED = CHECK_W'(3);
  localparam logic [CHECK_W-1:0] CHECK_LIMIT = CHECK_W'(4);
  localparam logic [CHECK_W-1:0] CHECK_CHANNELS = CHECK_W'(5);
  localparam logic [CHECK_W-1:0] CHECK_PAD = CHECK_W'(6);
  localparam logic [CHECK_W-1:0] CHECK_EMPTY = CHECK_W'(7);
  localparam logic [CHECK_W-1:0] CHECK_WRAP = CHECK_W'(8);
  localparam logic [CHECK_W-1:0] CHECK_OVERLAP = CHECK_W'(9);

  // staging fields
  localparam int SHAPE_HEIGHT_LSB = 16;
  localparam int CHANNELS_OUT_LSB = 16;
  localparam int MODE_KERNEL_LSB = 0;
  localparam int KERNEL_W = $bits(kernel_e);
  localparam int MODE_STRIDE2 = 4;
  localparam int MODE_POOL = 5;
  localparam int MODE_PAD_TOP = 8;
  localparam int MODE_PAD_BOTTOM = 9;
  localparam int MODE_PAD_LEFT = 10;
  localparam int MODE_PAD_RIGHT = 11;
  localparam int MODE_ZX_LSB = 16;
  localparam logic [APB_DATA_W-1:0] SHAPE_RESERVED = 32'hfc00_fc00;
  localparam logic [APB_DATA_W-1:0] CHANNELS_RESERVED = 32'hf800_f800;
  localparam logic [APB_DATA_W-1:0] MODE_RESERVED = 32'hff00_f0cc;
  localparam logic [APB_DATA_W-1:0] TAG_RESERVED = 32'hffff_0000;
  localparam logic [1:0] KERNEL_NONE = 2'd3;

  // product and size widths
  localparam int FACTOR_W = MAP_W;
  localparam int SPAN_W = MAP_W + 2;
  localparam int GROUPS_W = 7;
  localparam int CHUNKS_W = 9;
  localparam int BLOCKS_W = GROUPS_W + CHUNKS_W;
  localparam int UNITS_W = BLOCKS_W + 4;
  localparam int WGT_LEN_W = UNITS_W + 7;
  localparam int QUOTIENT_W = 5;
  localparam int REMAINDER_W = CH_W + 1;
  localparam int WIDE_CHUNK = 36;
  localparam int BLOCK_SHIFT = GROUP_SHIFT + 3;
  localparam int DW_BLOCK_SHIFT = GROUP_SHIFT + 1;
  localparam logic [WGT_LEN_W-1:0] BLOCK_MASK = WGT_LEN_W'(2 ** BLOCK_SHIFT - 1);
  localparam logic [WGT_LEN_W-1:0] DW_BLOCK_MASK = WGT_LEN_W'(2 ** DW_BLOCK_SHIFT - 1);
  localparam int PARAM_GROUP_SHIFT = GROUP_SHIFT + 4;
  localparam int COUNT_W = 4;

  typedef enum logic [2:0] {
    CHECK_IDLE,
    CHECK_SHAPE,
    CHECK_SIZE,
    CHECK_MUL,
    CHECK_WMUL,
    CHECK_SUM,
    CHECK_CMP
  } check_state_e;

  check_state_e state;
  logic [COUNT_W-1:0] count;

  logic [MAP_W-1:0] width;
  logic [MAP_W-1:0] height;
  logic [CH_W-1:0] in_chans;
  logic [CH_W-1:0] out_chans;
  logic [KERNEL_W-1:0] kernel;
  logic is_1x1;
  logic is_dw;
  logic stride2;
  logic pool;
  logic pad_top;
  logic pad_bottom;
  logic pad_left;
  logic pad_right;

  logic bad_reserved;
  logic bad_limit;
  logic bad_channels;
  logic bad_pad;
  logic signed [SPAN_W-1:0] span_h;
  logic signed [SPAN_W-1:0] span_w;
  logic [MAP_W-1:0] conv_h;
  logic [MAP_W-1:0] conv_w;
  logic [MAP_W-1:0] out_h;
  logic [MAP_W-1:0] out_w;
  logic [GROUPS_W-1:0] groups;
  logic [CHUNKS_W-1:0] chunks;
  logic [REMAINDER_W-1:0] remainder;
  logic [QUOTIENT_W-1:0] quotient;
  logic [REMAINDER_W-1:0] divisor;

  logic mul_load;
  logic mul_step;
  logic wmul_load;
  logic wmul_step;
  logic sum_step;
  logic [BLOCKS_W-1:0] blocks;

  logic [ADDR_W-1:0] in_end;
  logic [ADDR_W-1:0] out_end;
  logic [ADDR_W-1:0] wgt_end;
  logic [ADDR_W-1:0] param_end;
  logic [UNITS_W-1:0] wgt_units;
  logic [WGT_LEN_W-1:0] wgt_len_m1;
  logic in_wrap;
  logic out_wrap;
  logic wgt_wrap;
  logic param_wrap;
  logic [ADDR_W:0] wgt_sum;
  logic [ADDR_W:0] param_sum;

  logic empty;
  logic wrap;
  logic overlap;

  // field decode
  assign width = shape[MAP_W-1:0];
  assign height = shape[SHAPE_HEIGHT_LSB+:MAP_W];
  assign in_chans = channels[CH_W-1:0];
  assign out_chans = channels[CHANNELS_OUT_LSB+:CH_W];
  assign kernel = mode[MODE_KERNEL_LSB+:KERNEL_W];
  assign is_1x1 = (kernel == KERNEL_1X1);
  assign is_dw = (kernel == KERNEL_DW3X3);
  assign stride2 = mode[MODE_STRIDE2];
  assign pool = mode[MODE_POOL];
  assign pad_top = mode[MODE_PAD_TOP];
  assign pad_bottom = mode[MODE_PAD_BOTTOM];
  assign pad_left = mode[MODE_PAD_LEFT];
  assign pad_right = mode[MODE_PAD_RIGHT];

  // sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CHECK_IDLE;
      count <= '0;
    end else begin
      case (state)
        CHECK_IDLE: begin
          if (start) begin
            state <= CHECK_SHAPE;
          end
        end
        CHECK_SHAPE: begin
          state <= CHECK_SIZE;
        end
        CHECK_SIZE: begin
          state <= CHECK_MUL;
          count <= '0;
        end
        CHECK_MUL: begin
          if (count == COUNT_W'(FACTOR_W)) begin
            state <= CHECK_WMUL;
            count <= '0;
          end else begin
            count <= count + 1'b1;
          end
        end
        CHECK_WMUL: begin
          if (count == COUNT_W'(GROUPS_W)) begin
            state <= CHECK_SUM;
            count <= '0;
          end else begin
            count <= count + 1'b1;
          end
        end
        CHECK_SUM: begin
          if (count == COUNT_W'(2)) begin
            state <= CHECK_CMP;
            count <= '0;
          end else begin
            count <= count + 1'b1;
          end
        end
        CHECK_CMP: begin
          state <= CHECK_IDLE;
        end
        default: begin
          state <= CHECK_IDLE;
        end
      endcase
    end
  end

  // field checks and spans
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bad_reserved <= 1'b0;
      bad_limit <= 1'b0;
      bad_channels <= 1'b0;
      bad_pad <= 1'b0;
      span_h <= '0;
      span_w <= '0;
      groups <= '0;
    end else if (state == CHECK_SHAPE) begin
      bad_reserved <= ((shape & SHAPE_RESERVED) != '0) || ((channels & CHANNELS_RESERVED) != '0)
          || ((mode & MODE_RESERVED) != '0) || ((tag & TAG_RESERVED) != '0)
          || (kernel == KERNEL_NONE);
      bad_limit <= (width == '0) || (32'(width) > MAP_MAX) || (height == '0)
          || (32'(height) > MAP_MAX) || (in_chans == '0) || (32'(in_chans) > CH_MAX)
          || (out_chans == '0) || (32'(out_chans) > OUT_CH_MAX);
      bad_channels <= is_dw ? (out_chans != in_chans) : (out_chans[GROUP_SHIFT-1:0] != '0);
      bad_pad <= is_1x1 && (pad_top || pad_bottom || pad_left || pad_right);
      span_h <= SPAN_W'(height) + SPAN_W'(pad_top) + SPAN_W'(pad_bottom)
          - (is_1x1 ? SPAN_W'(1) : SPAN_W'(3));
      span_w <= SPAN_W'(width) + SPAN_W'(pad_left) + SPAN_W'(pad_right)
          - (is_1x1 ? SPAN_W'(1) : SPAN_W'(3));
      groups <= is_dw ? GROUPS_W'(((CH_W + 1)'(in_chans) + (CH_W + 1)'(LANES - 1)) >> GROUP_SHIFT)
          : GROUPS_W'(out_chans >> GROUP_SHIFT);
    end
  end

  // convolution and written shape
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      conv_h <= '0;
      conv_w <= '0;
    end else if (state == CHECK_SIZE) begin
      conv_h <= (span_h < 0) ? '0 : MAP_W'((stride2 ? (span_h >>> 1) : span_h) + 2'sd1);
      conv_w <= (span_w < 0) ? '0 : MAP_W'((stride2 ? (span_w >>> 1) : span_w) + 2'sd1);
    end
  end

  assign out_h   = pool ? (conv_h >> 1) : conv_h;
  assign out_w   = pool ? (conv_w >> 1) : conv_w;
  assign empty   = (span_h < 0) || (span_w < 0) || (out_h == '0) || (out_w == '0);

  // chunks per group, with ceil(C / 36) by restoring division
  assign divisor = REMAINDER_W'(WIDE_CHUNK) << (QUOTIENT_W - 32'(count));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      remainder <= '0;
      quotient  <= '0;
    end else if (state == CHECK_SHAPE) begin
      remainder <= REMAINDER_W'(in_chans) + REMAINDER_W'(WIDE_CHUNK - 1);
      quotient  <= '0;
    end else if ((state == CHECK_MUL) && (count != '0) && (32'(count) <= QUOTIENT_W)) begin
      if (remainder >= divisor) begin
        remainder <= remainder - divisor;
        quotient  <= {quotient[QUOTIENT_W-2:0], 1'b1};
      end else begin
        quotient <= {quotient[QUOTIENT_W-2:0], 1'b0};
      end
    end
  end

  always_comb begin
    case (kernel)
      KERNEL_1X1: chunks = CHUNKS_W'(quotient);
      KERNEL_DW3X3: chunks = CHUNKS_W'(1);
      default: chunks = CHUNKS_W'(((CH_W + 1)'(in_chans) + (CH_W + 1)'(3)) >> 2);
    endcase
  end

  // multiplier and adder steps
  assign mul_load  = (state == CHECK_MUL) && (count == '0);
  assign mul_step  = (state == CHECK_MUL) && (count != '0);
  assign wmul_load = (state == CHECK_WMUL) && (count == '0);
  assign wmul_step = (state == CHECK_WMUL) && (count != '0);
  assign sum_step  = (state == CHECK_SUM);

  gw_csr_mul #(
      .A_W(CHUNKS_W),
      .B_W(GROUPS_W)
  ) u_blocks_mul (
      .clk(clk),
      .rst_n(rst_n),
      .load(wmul_load),
      .step(wmul_step),
      .multiplicand(chunks),
      .multiplier(groups),
      .product(blocks)
  );

  // input and output ranges
  gw_csr_range #(
      .FACTOR_W(FACTOR_W),
      .COUNT_W (COUNT_W)
  ) u_in_range (
      .clk(clk),
      .rst_n(rst_n),
      .mul_load(mul_load),
      .mul_step(mul_step),
      .sum(sum_step),
      .count(count),
      .base(in_base),
      .ch_pitch(in_ch_pitch),
      .row_pitch(in_row_pitch),
      .last_channel(FACTOR_W'(in_chans - 1'b1)),
      .last_row(height - 1'b1),
      .last_byte(ADDR_W'(width - 1'b1)),
      .last(in_end),
      .wrap(in_wrap)
  );

  gw_csr_range #(
      .FACTOR_W(FACTOR_W),
      .COUNT_W (COUNT_W)
  ) u_out_range (
      .clk(clk),
      .rst_n(rst_n),
      .mul_load(mul_load),
      .mul_step(mul_step),
      .sum(sum_step),
      .count(count),
      .base(out_base),
      .ch_pitch(out_ch_pitch),
      .row_pitch(out_row_pitch),
      .last_channel(FACTOR_W'(out_chans - 1'b1)),
      .last_row(out_h - 1'b1),
      .last_byte(ADDR_W'(out_w - 1'b1)),
      .last(out_end),
      .wrap(out_wrap)
  );

  // weight and parameter ranges
  assign wgt_sum = {1'b0, wgt_base} + (ADDR_W + 1)'(wgt_len_m1);
  assign param_sum = {1'b0, param_base}
      + {1'b0, (ADDR_W'(groups - 1'b1) << PARAM_GROUP_SHIFT) | ADDR_W'(2 ** PARAM_GROUP_SHIFT - 1)};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wgt_end <= '0;
      param_end <= '0;
      wgt_units <= '0;
      wgt_len_m1 <= '0;
      wgt_wrap <= 1'b0;
      param_wrap <= 1'b0;
    end else if (sum_step) begin
      case (count)
        COUNT_W'(0): begin
          wgt_units  <= UNITS_W'(blocks) + (UNITS_W'(blocks) << 3);
          param_end  <= param_sum[ADDR_W-1:0];
          param_wrap <= param_sum[ADDR_W];
        end
        COUNT_W'(1): begin
          wgt_len_m1 <= is_dw ? {WGT_LEN_W'(wgt_units - 1'b1) << DW_BLOCK_SHIFT} | DW_BLOCK_MASK
              : {WGT_LEN_W'(wgt_units - 1'b1) << BLOCK_SHIFT} | BLOCK_MASK;
        end
        default: begin
          wgt_end  <= wgt_sum[ADDR_W-1:0];
          wgt_wrap <= wgt_sum[ADDR_W];
        end
      endcase
    end
  end

  // wrap and overlap, valid only when every end fits 32 bits
  assign wrap = in_wrap || out_wrap || wgt_wrap || param_wrap;
  assign overlap = ((out_base <= in_end) && (in_base <= out_end))
      || ((out_base <= wgt_end) && (wgt_base <= out_end))
      || ((out_base <= param_end) && (param_base <= out_end));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
      code <= CHECK_PASS;
    end else begin
      done <= (state == CHECK_CMP);
      if (state == CHECK_CMP) begin
        if (bad_reserved) begin
          code <= CHECK_RESERVED;
        end else if (bad_limit) begin
          code <= CHECK_LIMIT;
        end else if (bad_channels) begin
          code <= CHECK_CHANNELS;
        end else if (bad_pad) begin
          code <= CHECK_PAD;
        end else if (empty) begin
          code <= CHECK_EMPTY;
        end else if (wrap) begin
          code <= CHECK_WRAP;
        end else if (overlap) begin
          code <= CHECK_OVERLAP;
        end else begin
          code <= CHECK_PASS;
        end
      end
    end
  end

  // descriptor as staged
  always_comb begin
    staged = '0;
    staged.tag = tag[TAG_W-1:0];
    staged.in_base = in_base;
    staged.out_base = out_base;
    staged.wgt_base = wgt_base;
    staged.param_base = param_base;
    staged.in_row_pitch = in_row_pitch;
    staged.in_ch_pitch = in_ch_pitch;
    staged.out_row_pitch = out_row_pitch;
    staged.out_ch_pitch = out_ch_pitch;
    staged.in_width = width;
    staged.in_height = height;
    staged.in_channels = in_chans;
    staged.out_channels = out_chans;
    staged.kernel = kernel_e'(kernel);
    staged.stride2 = stride2;
    staged.pool = pool;
    staged.pad_top = pad_top;
    staged.pad_bottom = pad_bottom;
    staged.pad_left = pad_left;
    staged.pad_right = pad_right;
    staged.zx = mode[MODE_ZX_LSB+:ACT_W];
    staged.conv_width = conv_w;
    staged.conv_height = conv_h;
    staged.out_width = out_w;
    staged.out_height = out_h;
  end

endmodule
