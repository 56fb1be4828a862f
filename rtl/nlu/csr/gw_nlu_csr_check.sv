module gw_nlu_csr_check
  import gw_pkg::*;
  import gw_nlu_pkg::*;
#(
    parameter int CHECK_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic start,

    // staging registers
    input logic [ADDR_W-1:0] in_base,
    input logic [ADDR_W-1:0] out_base,
    input logic [ADDR_W-1:0] in_row_pitch,
    input logic [ADDR_W-1:0] in_ch_pitch,
    input logic [ADDR_W-1:0] out_row_pitch,
    input logic [ADDR_W-1:0] out_ch_pitch,
    input logic [APB_DATA_W-1:0] shape,
    input logic [APB_DATA_W-1:0] channels,
    input logic [APB_DATA_W-1:0] func,
    input logic [APB_DATA_W-1:0] scale,
    input logic [APB_DATA_W-1:0] out_zero,
    input logic [APB_DATA_W-1:0] tag,

    // result, held until the next start
    output logic done,
    output logic [CHECK_W-1:0] code,
    output nlu_desc_t staged
);

  // check codes owned by this unit
  localparam logic [CHECK_W-1:0] CHECK_PASS = CHECK_W'(0);
  localparam logic [CHECK_W-1:0] CHECK_RESERVED = CHECK_W'(3);
  localparam logic [CHECK_W-1:0] CHECK_FUNCTION = CHECK_W'(4);
  localparam logic [CHECK_W-1:0] CHECK_SHAPE = CHECK_W'(5);
  localparam logic [CHECK_W-1:0] CHECK_SCALE = CHECK_W'(6);
  localparam logic [CHECK_W-1:0] CHECK_ZERO = CHECK_W'(7);
  localparam logic [CHECK_W-1:0] CHECK_WRAP = CHECK_W'(8);
  localparam logic [CHECK_W-1:0] CHECK_OVERLAP = CHECK_W'(9);

  // staging fields
  localparam int SHAPE_HEIGHT_LSB = 16;
  localparam int FUNC_CODE_W = 3;
  localparam int FUNC_OUT16 = 4;
  localparam int FUNC_Q_LSB = 8;
  localparam int FUNC_Q_FIELD_W = 5;
  localparam int FUNC_ZX_LSB = 16;
  localparam int SCALE_K_LSB = 16;
  localparam int SCALE_K_FIELD_W = 6;
  localparam logic [APB_DATA_W-1:0] SHAPE_RESERVED = 32'hfc00_fc00;
  localparam logic [APB_DATA_W-1:0] CHANNELS_RESERVED = 32'hffff_f800;
  localparam logic [APB_DATA_W-1:0] FUNC_RESERVED = 32'hff00_e0e8;
  localparam logic [APB_DATA_W-1:0] SCALE_RESERVED = 32'hffc0_0000;
  localparam logic [APB_DATA_W-1:0] OUT_ZERO_RESERVED = 32'hffff_0000;
  localparam logic [APB_DATA_W-1:0] TAG_RESERVED = 32'hffff_0000;
  localparam int FUNC_LAST = 3;

  // both range products step through the channel count's width
  localparam int FACTOR_W = CH_W;
  localparam int COUNT_W = 4;
  localparam int SUM_STEPS = 3;

  typedef enum logic [2:0] {
    CHECK_IDLE,
    CHECK_MUL,
    CHECK_SUM,
    CHECK_CMP
  } check_state_e;

  check_state_e state;
  logic [COUNT_W-1:0] count;

  logic [MAP_W-1:0] width;
  logic [MAP_W-1:0] height;
  logic [CH_W-1:0] chans;
  logic [FUNC_CODE_W-1:0] func_code;
  logic out16;
  logic [FUNC_Q_FIELD_W-1:0] q_field;
  logic [SCALE_K_FIELD_W-1:0] k_field;
  logic [SCALE_M_W-1:0] m;
  logic [OUT_W-1:0] zy;

  logic bad_reserved;
  logic bad_function;
  logic bad_shape;
  logic bad_scale;
  logic bad_zero;
  logic in_place;

  logic mul_load;
  logic mul_step;
  logic sum_step;

  logic [ADDR_W-1:0] in_end;
  logic [ADDR_W-1:0] out_end;
  logic in_wrap;
  logic out_wrap;
  logic [MAP_W:0] out_row_bytes;

  logic overlap;

  // field decode
  assign width = shape[MAP_W-1:0];
  assign height = shape[SHAPE_HEIGHT_LSB+:MAP_W];
  assign chans = channels[CH_W-1:0];
  assign func_code = func[FUNC_CODE_W-1:0];
  assign out16 = func[FUNC_OUT16];
  assign q_field = func[FUNC_Q_LSB+:FUNC_Q_FIELD_W];
  assign m = scale[SCALE_M_W-1:0];
  assign k_field = scale[SCALE_K_LSB+:SCALE_K_FIELD_W];
  assign zy = out_zero[OUT_W-1:0];

  // sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CHECK_IDLE;
      count <= '0;
    end else begin
      case (state)
        CHECK_IDLE: begin
          if (start) begin
            state <= CHECK_MUL;
            count <= '0;
          end
        end
        CHECK_MUL: begin
          if (count == COUNT_W'(FACTOR_W)) begin
            state <= CHECK_SUM;
            count <= '0;
          end else begin
            count <= count + 1'b1;
          end
        end
        CHECK_SUM: begin
          if (count == COUNT_W'(SUM_STEPS - 1)) begin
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

  // field checks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bad_reserved <= 1'b0;
      bad_function <= 1'b0;
      bad_shape <= 1'b0;
      bad_scale <= 1'b0;
      bad_zero <= 1'b0;
      in_place <= 1'b0;
    end else if (mul_load) begin
      bad_reserved <= ((shape & SHAPE_RESERVED) != '0) || ((channels & CHANNELS_RESERVED) != '0)
          || ((func & FUNC_RESERVED) != '0) || ((scale & SCALE_RESERVED) != '0)
          || ((out_zero & OUT_ZERO_RESERVED) != '0) || ((tag & TAG_RESERVED) != '0);
      bad_function <= (32'(func_code) > FUNC_LAST);
      bad_shape <= (width == '0) || (32'(width) > MAP_MAX) || (height == '0)
          || (32'(height) > MAP_MAX) || (chans == '0) || (32'(chans) > CH_MAX);
      bad_scale <= (m == '0) || (32'(k_field) > SCALE_K_MAX) || (32'(q_field) > Q_MAX);
      bad_zero <= !out16 && ($signed(zy) < -16'sd128 || $signed(zy) > 16'sd127);
      in_place <= (in_base == out_base) && (in_row_pitch == out_row_pitch)
          && (in_ch_pitch == out_ch_pitch) && !out16;
    end
  end

  // input and output ranges
  assign mul_load = (state == CHECK_MUL) && (count == '0);
  assign mul_step = (state == CHECK_MUL) && (count != '0);
  assign sum_step = (state == CHECK_SUM);
  assign out_row_bytes = out16 ? {width, 1'b0} : {1'b0, width};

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
      .last_channel(chans - 1'b1),
      .last_row(FACTOR_W'(height - 1'b1)),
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
      .last_channel(chans - 1'b1),
      .last_row(FACTOR_W'(height - 1'b1)),
      .last_byte(ADDR_W'(out_row_bytes - 1'b1)),
      .last(out_end),
      .wrap(out_wrap)
  );

  // closed intervals, valid only when both ends fit 32 bits
  assign overlap = (out_base <= in_end) && (in_base <= out_end) && !in_place;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
      code <= CHECK_PASS;
    end else begin
      done <= (state == CHECK_CMP);
      if (state == CHECK_CMP) begin
        if (bad_reserved) begin
          code <= CHECK_RESERVED;
        end else if (bad_function) begin
          code <= CHECK_FUNCTION;
        end else if (bad_shape) begin
          code <= CHECK_SHAPE;
        end else if (bad_scale) begin
          code <= CHECK_SCALE;
        end else if (bad_zero) begin
          code <= CHECK_ZERO;
        end else if (in_wrap || out_wrap) begin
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
    staged.func = nlu_func_e'(func_code[$bits(nlu_func_e)-1:0]);
    staged.out16 = out16;
    staged.q = q_field[Q_W-1:0];
    staged.zx = func[FUNC_ZX_LSB+:ACT_W];
    staged.zy = zy;
    staged.m = m;
    staged.k = k_field[SCALE_K_W-1:0];
    staged.in_base = in_base;
    staged.out_base = out_base;
    staged.in_row_pitch = in_row_pitch;
    staged.in_ch_pitch = in_ch_pitch;
    staged.out_row_pitch = out_row_pitch;
    staged.out_ch_pitch = out_ch_pitch;
    staged.width = width;
    staged.height = height;
    staged.channels = chans;
    staged.in_last = in_end;
    staged.out_last = out_end;
  end

endmodule
