typedef enum int {
  SHAPE_SMALL,
  SHAPE_WIDE,
  SHAPE_DEEP,
  SHAPE_TALL,
  SHAPE_SINGLE
} gw_nlu_tb_shape_e;

typedef enum int {
  SCALE_TINY,
  SCALE_HUGE,
  SCALE_MIDDLE,
  SCALE_ANY
} gw_nlu_tb_scale_e;

typedef enum int {
  PITCH_PLANAR,
  PITCH_ROWS,
  PITCH_PADDED,
  PITCH_OVERLAPPED
} gw_nlu_tb_pitch_e;

// control fields are solved here, values follow in post_randomize from the run's generator
class gw_nlu_tb_rand_desc;
  rand int func;
  rand int out16;
  rand int shape;
  rand int scale;
  rand int in_pitch;
  rand int out_pitch;
  rand int q_kind;
  rand int zx_kind;
  rand int zy_kind;
  rand int input_kind;
  rand int in_place;

  // shape taken from a producer, zero when free
  int fixed_width;
  int fixed_height;
  int fixed_channels;
  int work_limit = 6000;

  gw_nlu_tb_desc desc;
  gw_tb_rng rng;

  constraint func_c {
    func inside {[FUNC_SIGMOID : FUNC_SOFTMAX_S]};
    in_place inside {[0 : 1]};
    in_place dist {0 := 9, 1 := 1};
    out16 inside {[0 : 1]};
  }

  // Weight out16 only when the descriptor is not in place. Verilator picks the bucket of each
  // dist before it solves the implication, and a separate out16 dist failed about one draw in 25.
  constraint width_c {
    if (in_place == 1) out16 == 0;
    else out16 dist {0 := 3, 1 := 2};
  }

  constraint shape_c {
    shape inside {[SHAPE_SMALL : SHAPE_SINGLE]};
    shape dist {SHAPE_SMALL := 10, SHAPE_WIDE := 3, SHAPE_DEEP := 3, SHAPE_TALL := 2,
                SHAPE_SINGLE := 1};
  }

  constraint format_c {
    scale inside {[SCALE_TINY : SCALE_ANY]};
    scale dist {SCALE_TINY := 2, SCALE_HUGE := 2, SCALE_MIDDLE := 4, SCALE_ANY := 2};
    in_pitch inside {[PITCH_PLANAR : PITCH_OVERLAPPED]};
    in_pitch dist {PITCH_PLANAR := 4, PITCH_ROWS := 4, PITCH_PADDED := 3, PITCH_OVERLAPPED := 1};
    out_pitch inside {[PITCH_PLANAR : PITCH_PADDED]};
    out_pitch dist {PITCH_PLANAR := 4, PITCH_ROWS := 4, PITCH_PADDED := 3};
    q_kind inside {[0 : 2]};
    q_kind dist {0 := 1, 1 := 1, 2 := 3};
    zx_kind inside {[0 : 3]};
    zx_kind dist {0 := 1, 1 := 1, 2 := 2, 3 := 4};
    zy_kind inside {[0 : 3]};
    zy_kind dist {0 := 1, 1 := 1, 2 := 2, 3 := 4};
    input_kind inside {[0 : 3]};
    input_kind dist {0 := 6, 1 := 1, 2 := 2, 3 := 1};
  }

  function new(gw_tb_rng random);
    rng = random;
  endfunction

  function int pick_side(int low, int high);
    return rng.range(low, high);
  endfunction

  function void draw_shape();
    int width;
    int height;
    int channels;
    if (fixed_width > 0) begin
      desc.width = fixed_width;
      desc.height = fixed_height;
      desc.channels = fixed_channels;
      return;
    end
    case (shape)
      SHAPE_WIDE: begin
        width = rng.percent(25) ? 512 : rng.range(64, 511);
        height = rng.range(1, 2);
        channels = rng.range(1, 3);
      end
      SHAPE_DEEP: begin
        width = rng.range(1, 4);
        height = rng.range(1, 4);
        channels = rng.percent(15) ? rng.range(512, 1024) : rng.range(17, 300);
      end
      SHAPE_TALL: begin
        width = rng.range(1, 6);
        height = rng.percent(20) ? 512 : rng.range(16, 300);
        channels = rng.range(1, 2);
      end
      SHAPE_SINGLE: begin
        width = 1;
        height = 1;
        channels = rng.range(1, 2);
      end
      default: begin
        width = rng.percent(15) ? 1 : rng.range(2, 40);
        height = rng.percent(15) ? 1 : rng.range(2, 16);
        channels = rng.percent(15) ? 1 : rng.range(2, 24);
      end
    endcase

    // keep the run short enough for CI
    while (longint'(width) * height * channels > work_limit) begin
      if (channels > 1) channels = (channels + 1) / 2;
      else if (height > 1) height = (height + 1) / 2;
      else width = (width + 1) / 2;
    end
    desc.width = width;
    desc.height = height;
    desc.channels = channels;
  endfunction

  function void draw_format();
    desc.func = func;
    desc.out16 = out16;
    case (scale)
      // every softmax term equal
      SCALE_TINY: begin
        desc.scale_m = rng.range(1, 8);
        desc.scale_k = rng.range(24, 31);
      end
      // every term but the maximum underflows
      SCALE_HUGE: begin
        desc.scale_m = rng.range(20000, 65535);
        desc.scale_k = rng.range(0, 2);
      end
      SCALE_MIDDLE: begin
        desc.scale_m = rng.range(1, 65535);
        desc.scale_k = rng.range(14, 22);
      end
      default: begin
        desc.scale_m = rng.range(1, 65535);
        desc.scale_k = rng.range(0, 31);
      end
    endcase
    case (q_kind)
      0: desc.q = 0;
      1: desc.q = 15;
      default: desc.q = rng.range(0, 15);
    endcase
    case (zx_kind)
      0: desc.zx = -128;
      1: desc.zx = 127;
      2: desc.zx = 0;
      default: desc.zx = rng.range(-128, 127);
    endcase
    case (zy_kind)
      0: desc.zy = out16 ? -32768 : -128;
      1: desc.zy = out16 ? 32767 : 127;
      2: desc.zy = rng.coin() ? 0 : (out16 ? -(1 << desc.q) / 2 : rng.range(-8, 8));
      default: desc.zy = out16 ? rng.range(-32768, 32767) : rng.range(-128, 127);
    endcase
  endfunction

  // pitches in bytes for a layout, with gaps of any alignment where padded
  function void layout(int kind, int element, output bit [31:0] row_pitch,
                       output bit [31:0] ch_pitch);
    int row = element * desc.width;
    case (kind)
      PITCH_PLANAR: begin
        row_pitch = 32'(row);
        ch_pitch = 32'(desc.height * row);
      end
      PITCH_ROWS: begin
        ch_pitch = 32'(row);
        row_pitch = 32'(desc.channels * row);
      end
      PITCH_PADDED: begin
        if (rng.coin()) begin
          row_pitch = 32'(row + rng.range(1, 40));
          ch_pitch = 32'(desc.height) * row_pitch + 32'(rng.range(0, 100));
        end else begin
          ch_pitch = 32'(row + rng.range(1, 40));
          row_pitch = 32'(desc.channels) * ch_pitch + 32'(rng.range(0, 100));
        end
      end
      // input rows or channels that share bytes, down to a pitch of zero
      default: begin
        row_pitch = 32'(rng.range(0, row));
        ch_pitch = 32'(rng.range(0, desc.height * row));
      end
    endcase
  endfunction

  function void post_randomize();
    desc = new();
    draw_shape();
    draw_format();
    layout(in_place ? out_pitch : in_pitch, 1, desc.in_row_pitch, desc.in_ch_pitch);
    layout(out_pitch, desc.element_bytes(), desc.out_row_pitch, desc.out_ch_pitch);
    if (in_place) begin
      desc.in_row_pitch = desc.out_row_pitch;
      desc.in_ch_pitch = desc.out_ch_pitch;
    end
  endfunction

  function bit [7:0] input_value();
    case (input_kind)
      1: return 8'(desc.zx);
      2: return 8'(desc.zx + rng.range(-3, 3));
      3: return rng.coin() ? 8'h80 : 8'h7f;
      default: return 8'(rng.next());
    endcase
  endfunction
endclass
