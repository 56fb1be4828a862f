// lanes of the build, which is the size of an output-channel group
`ifdef GW_LANES
localparam int TbLanes = `GW_LANES;
`else
localparam int TbLanes = 16;
`endif

typedef enum int {
  PROFILE_SMALL,
  PROFILE_WIDE,
  PROFILE_DEEP,
  PROFILE_GROUPS,
  PROFILE_TALL,
  PROFILE_BURST
} gw_tb_profile_e;

typedef enum int {
  LAYOUT_DENSE,
  LAYOUT_PITCHED,
  LAYOUT_INTERLEAVED,
  LAYOUT_OVERLAPPED
} gw_tb_layout_e;

// descriptor fields are solved here, payloads are filled by the sequence
class gw_tb_rand_layer;
  rand int profile;
  rand int kernel;
  rand int stride;
  rand int pool;
  rand int pad_top;
  rand int pad_bottom;
  rand int pad_left;
  rand int pad_right;
  rand int width;
  rand int height;
  rand int channels;
  rand int groups;
  rand int zero_point;
  rand int pad_kind;
  rand int in_layout;
  rand int out_layout;
  rand int weight_pattern;
  rand int param_pattern;
  rand int clamp_style;
  rand int input_pattern;
  rand int odd_shape;

  // shape fixed by a producer, zero when free
  int fixed_width;
  int fixed_height;
  int fixed_channels;
  int fixed_kernel = -1;
  int fixed_stride;
  int fixed_pool = -1;
  int fixed_pads = -1;

  // push check that the packed words are broken for, and planted payload fault
  int malformed;
  int fault;

  // derived
  int out_channels;
  int conv_height;
  int conv_width;
  int out_height;
  int out_width;
  int chunks;
  int block_bytes;
  bit [15:0] tag;
  bit [31:0] in_base;
  bit [31:0] out_base;
  bit [31:0] wgt_base;
  bit [31:0] param_base;
  bit [31:0] in_row_pitch;
  bit [31:0] in_ch_pitch;
  bit [31:0] out_row_pitch;
  bit [31:0] out_ch_pitch;
  bit [31:0] words[12];
  bit produced_input;

  gw_tb_rng rng;

  // The simulator picks the bucket of every dist before it solves the other constraints, so
  // each dist sits in a branch that any pick of the other buckets leaves solvable.
  constraint kind_c {
    kernel inside {[0 : 2]};
    stride inside {[1 : 2]};
    pool inside {[0 : 1]};
    pad_top inside {[0 : 1]};
    pad_bottom inside {[0 : 1]};
    pad_left inside {[0 : 1]};
    pad_right inside {[0 : 1]};
    kernel == 1 -> pad_top + pad_bottom + pad_left + pad_right == 0;
    pad_kind inside {[0 : 2]};
    pad_kind == 0 -> pad_top + pad_bottom + pad_left + pad_right == 0;
    pad_kind == 1 -> pad_top + pad_bottom + pad_left + pad_right inside {[1 : 3]};
    pad_kind == 2 -> pad_top + pad_bottom + pad_left + pad_right == 4;
    zero_point inside {[-128 : 127]};
    zero_point dist {0 := 2, [-24 : 24] :/ 5, [-128 : 127] :/ 3};
  }

  constraint shape_c {
    width inside {[1 : 512]};
    height inside {[1 : 512]};
    channels inside {[1 : 1024]};
    groups inside {[1 : 64]};
    kernel == 2 -> TbLanes * groups >= channels && TbLanes * groups < channels + TbLanes;
    profile inside {[PROFILE_SMALL : PROFILE_BURST]};
    fixed_width == 0 -> profile dist {
      PROFILE_SMALL := 12,
      PROFILE_WIDE := 3,
      PROFILE_DEEP := 3,
      PROFILE_GROUPS := 2,
      PROFILE_TALL := 2,
      PROFILE_BURST := 1
    };

    // the written output must have rows and columns
    height + pad_top + pad_bottom >= (kernel == 1 ? 1 : 3) + (pool == 1 ? stride : 0);
    width + pad_left + pad_right >= (kernel == 1 ? 1 : 3) + (pool == 1 ? stride : 0);
  }

  constraint profile_c {
    fixed_width == 0 && profile == PROFILE_SMALL -> {
      width dist {1 := 2, [2 : 15] :/ 6, [16 : 40] :/ 2};
      height dist {1 := 2, [2 : 15] :/ 6, [16 : 24] :/ 1};
      width <= 40;
      height <= 24;
    }
    fixed_width == 0 && profile == PROFILE_WIDE -> {
      width dist {[64 : 511] :/ 8, 512 := 2};
      width >= 64;
      height <= 3;
    }
    fixed_width == 0 && profile == PROFILE_DEEP -> {
      width <= 4;
      height <= 4;
    }
    fixed_width == 0 && profile == PROFILE_GROUPS -> {
      width <= 5;
      height <= 5;
    }
    fixed_width == 0 && profile == PROFILE_TALL -> {
      height dist {[16 : 72] :/ 8, [73 : 511] :/ 1, 512 := 1};
      height >= 16;
      height <= 72 -> width inside {[8 : 40]};
      height > 72 -> width <= 6;
    }
    // two output rows of a slot fill 64 words from a page-aligned base
    fixed_width == 0 && profile == PROFILE_BURST -> {
      width inside {[505 : 511]};
      height inside {[2 : 6]};
      kernel != 2;
      stride == 1;
      pool == 0;
      pad_top == (kernel == 1 ? 0 : 1);
      pad_bottom == pad_top;
      pad_left == pad_top;
      pad_right == pad_top;
    }
    fixed_channels == 0 && profile == PROFILE_SMALL -> {
      channels dist {1 := 3, [2 : 3] :/ 2, 4 := 2, [5 : 35] :/ 4, 36 := 1, [37 : 48] :/ 1};
      channels <= 48;
      kernel != 2 -> groups <= 3;
    }
    fixed_channels == 0 && profile == PROFILE_WIDE -> {
      channels <= 3;
      kernel != 2 -> groups == 1;
    }
    fixed_channels == 0 && profile == PROFILE_DEEP -> {
      channels dist {[37 : 1023] :/ 6, 1024 := 3};
      channels >= 37;
      kernel != 2 -> groups <= 2;
    }
    fixed_channels == 0 && profile == PROFILE_GROUPS -> {
      kernel == 2 -> channels > TbLanes;
      kernel != 2 -> channels <= 6;
      kernel != 2 -> groups dist {[2 : 63] :/ 6, 64 := 3};
      kernel != 2 -> groups >= 2;
    }
    fixed_channels == 0 && profile == PROFILE_TALL -> {
      channels <= 4;
      kernel != 2 -> groups == 1;
    }
    fixed_channels == 0 && profile == PROFILE_BURST -> {
      channels <= 2;
      groups == 1;
    }
  }

  // odd maps under stride 2 with right padding, and odd convolution outputs under pooling
  constraint odd_c {
    odd_shape inside {[0 : 1]};
    odd_shape dist {0 := 1, 1 := 1};
    // a side of 512 cannot be odd, so such a map keeps its drawn shape
    if (fixed_width == 0 && odd_shape == 1 && width < 512 && height < 512) {
      stride == 2 -> (width & 1) == 1 && (height & 1) == 1;
      stride == 2 && kernel != 1 && pad_kind != 0 -> pad_right == 1;
      stride == 1 && pool == 1 ->
          ((width + pad_left + pad_right) & 1) == 1 && ((height + pad_top + pad_bottom) & 1) == 1;
    }
  }

  // Weighted kernel and padding, each left to the solver where a weight could conflict with the
  // profile or with a small map. Pooling has no weight, because a weighted pool failed about one
  // layer in 40 even where the map was large enough for it.
  constraint weight_c {
    if (fixed_kernel < 0) {
      if (fixed_width == 0 && profile == PROFILE_BURST) kernel dist {0 := 5, 1 := 3};
      else kernel dist {0 := 5, 1 := 3, 2 := 3};
    }
    if (kernel == 1) pad_kind == 0;
    else if (fixed_width == 0 && profile == PROFILE_BURST) pad_kind == 2;
    else if (fixed_pads < 0 && width >= 3 && height >= 3) pad_kind dist {0 := 3, 1 := 4, 2 := 3};
  }

  constraint fixed_c {
    fixed_width != 0 -> width == fixed_width && height == fixed_height;
    fixed_channels != 0 -> channels == fixed_channels;
    fixed_channels != 0 && kernel != 2 -> groups <= 2;
    fixed_kernel >= 0 -> kernel == fixed_kernel;
    fixed_stride != 0 -> stride == fixed_stride;
    fixed_pool >= 0 -> pool == fixed_pool;
    fixed_pads >= 0 -> pad_top == (fixed_pads & 1) && pad_bottom == ((fixed_pads >> 1) & 1) &&
        pad_left == ((fixed_pads >> 2) & 1) && pad_right == ((fixed_pads >> 3) & 1);
  }

  constraint layout_c {
    in_layout inside {[LAYOUT_DENSE : LAYOUT_OVERLAPPED]};
    out_layout inside {[LAYOUT_DENSE : LAYOUT_INTERLEAVED]};
    in_layout dist {
      LAYOUT_DENSE := 4,
      LAYOUT_PITCHED := 4,
      LAYOUT_INTERLEAVED := 2,
      LAYOUT_OVERLAPPED := 1
    };
    profile != PROFILE_BURST -> out_layout dist {LAYOUT_DENSE := 4, LAYOUT_PITCHED := 4, LAYOUT_INTERLEAVED := 2};
    profile == PROFILE_BURST -> out_layout == LAYOUT_DENSE;
  }

  constraint payload_c {
    weight_pattern inside {[0 : 3]};
    weight_pattern dist {0 := 6, 1 := 2, 2 := 2, 3 := 2};
    param_pattern inside {[0 : 4]};
    param_pattern dist {0 := 8, 1 := 2, 2 := 2, 3 := 1, 4 := 1};
    clamp_style inside {[0 : 3]};
    input_pattern inside {[0 : 2]};
    input_pattern dist {0 := 6, 1 := 2, 2 := 2};
  }

  function new(gw_tb_rng random);
    rng = random;
  endfunction

  function int kernel_size();
    return kernel == 1 ? 1 : 3;
  endfunction

  function void post_randomize();
    int size = kernel_size();
    // ties need small accumulators
    if (param_pattern == 1) begin
      weight_pattern = 3;
      input_pattern = 2;
    end
    out_channels = kernel == 2 ? channels : TbLanes * groups;
    conv_height = (height + pad_top + pad_bottom - size) / stride + 1;
    conv_width = (width + pad_left + pad_right - size) / stride + 1;
    out_height = pool ? conv_height / 2 : conv_height;
    out_width = pool ? conv_width / 2 : conv_width;
    case (kernel)
      0: chunks = (channels + 3) / 4;
      1: chunks = (channels + 35) / 36;
      default: chunks = 1;
    endcase
    block_bytes = kernel == 2 ? TbLanes * 18 : TbLanes * 72;
    in_row_pitch = 0;
    out_row_pitch = 0;
    if (produced_input) return;
    layout(in_layout, width, height, channels, in_row_pitch, in_ch_pitch);
  endfunction

  function void layout(int kind, int columns, int rows, int planes, output bit [31:0] row_pitch,
                       output bit [31:0] ch_pitch);
    int extra = rng.percent(30) ? 16 * rng.range(1, 4) : rng.range(1, 40);
    case (kind)
      LAYOUT_DENSE: begin
        row_pitch = 32'(columns);
        ch_pitch = 32'(columns * rows);
      end
      LAYOUT_PITCHED: begin
        row_pitch = 32'(columns + extra);
        ch_pitch = row_pitch * 32'(rows) + 32'(rng.percent(50) ? 0 : rng.range(1, 100));
      end
      // pitches below the row length, down to zero, are legal for an input and share bytes
      LAYOUT_OVERLAPPED: begin
        row_pitch = 32'(rng.percent(40) ? 0 : rng.range(1, columns));
        ch_pitch = 32'(rng.percent(40) ? 0 : rng.range(1, columns * rows));
      end
      default: begin
        ch_pitch = 32'(columns + (rng.coin() ? 0 : extra));
        row_pitch = ch_pitch * 32'(planes);
      end
    endcase
  endfunction

  function void place_output();
    layout(out_layout, out_width, out_height, out_channels, out_row_pitch, out_ch_pitch);
  endfunction

  // array beats and memory words, a bound on simulation time
  function longint work();
    longint pixels = longint'(conv_height) * conv_width;
    longint beats = kernel == 2 ? (pixels + 3) / 4 * ((channels + TbLanes - 1) / TbLanes) :
        pixels * chunks * groups;
    return beats + (in_bytes() + wgt_bytes() + out_bytes()) / 16;
  endfunction

  function longint in_bytes();
    return longint'(channels - 1) * in_ch_pitch + longint'(height - 1) * in_row_pitch + width;
  endfunction

  function longint out_bytes();
    return longint'(out_channels - 1) * out_ch_pitch + longint'(out_height - 1) * out_row_pitch +
        out_width;
  endfunction

  function longint wgt_bytes();
    return longint'((out_channels + TbLanes - 1) / TbLanes) * chunks * block_bytes;
  endfunction

  function longint param_bytes();
    return longint'((out_channels + TbLanes - 1) / TbLanes) * TbLanes * 16;
  endfunction

  function void pack();
    words[0] = in_base;
    words[1] = out_base;
    words[2] = wgt_base;
    words[3] = param_base;
    words[4] = in_row_pitch;
    words[5] = in_ch_pitch;
    words[6] = out_row_pitch;
    words[7] = out_ch_pitch;
    words[8] = {6'd0, 10'(height), 6'd0, 10'(width)};
    words[9] = {5'd0, 11'(out_channels), 5'd0, 11'(channels)};
    words[10] = {8'd0, 8'(zero_point), 4'd0, 1'(pad_right), 1'(pad_left), 1'(pad_bottom),
                 1'(pad_top), 2'd0, 1'(pool), stride == 2, 2'd0, 2'(kernel)};
    words[11] = {16'd0, tag};
  endfunction

  // break the packed words so that the push check of code malformed refuses them
  function void break_words();
    case (malformed)
      3: begin
        case (rng.range(0, 4))
          0: words[8][10+rng.range(0, 5)] = 1'b1;
          1: words[9][27+rng.range(0, 4)] = 1'b1;
          2: words[10][1:0] = 2'd3;
          3: words[10][24+rng.range(0, 7)] = 1'b1;
          default: words[11][16+rng.range(0, 15)] = 1'b1;
        endcase
      end
      4: begin
        case (rng.range(0, 3))
          0: words[8][9:0] = rng.coin() ? 10'd0 : 10'(rng.range(513, 1023));
          1: words[8][25:16] = rng.coin() ? 10'd0 : 10'(rng.range(513, 1023));
          2: words[9][10:0] = rng.coin() ? 11'd0 : 11'(rng.range(1025, 2047));
          default: words[9][26:16] = rng.coin() ? 11'd0 : 11'(rng.range(1025, 2047));
        endcase
      end
      5:
      words[9][26:16] = words[10][1:0] == 2 ? words[9][10:0] + 11'd1 :
          words[9][26:16] + 11'(TbLanes / 2);
      6: begin
        words[10][1:0] = 2'd1;
        words[10][8+rng.range(0, 3)] = 1'b1;
      end
      7: begin
        words[10][1:0] = 2'd0;
        words[10][11:8] = 4'd0;
        if (rng.coin()) words[8][9:0] = 10'(rng.range(1, 2));
        else words[8][25:16] = 10'(rng.range(1, 2));
      end
      // the range must end past the top, so the base depends on its length
      8: begin
        int index = rng.range(0, 3);
        longint sizes[4] = '{in_bytes(), out_bytes(), wgt_bytes(), param_bytes()};
        if (sizes[index] < 2) index = 2;
        words[index] = 32'(64'h1_0000_0000 - sizes[index] + rng.range(1, sizes[index] > 64 ? 64 :
                                                                        int'(sizes[index]) - 1));
      end
      9: begin
        case (rng.range(0, 2))
          0: words[1] = words[0];
          1: words[1] = words[2] + 32'(rng.range(0, 15));
          default: words[1] = words[3] - 32'(rng.range(0, out_bytes() > 16 ? 15 :
                                                        int'(out_bytes()) - 1));
        endcase
      end
      default: ;
    endcase
  endfunction

  function string describe();
    string kinds[3] = '{"3x3", "1x1", "dw"};
    return $sformatf({"tag %04h %s W %0d H %0d C %0d Co %0d stride %0d pool %0d pad %0d%0d%0d%0d",
                      " zx %0d layouts %0d %0d weights %0d params %0d malformed %0d fault %0d"},
                     tag, kinds[kernel], width, height, channels, out_channels, stride, pool,
                     pad_top, pad_bottom, pad_left, pad_right, zero_point, in_layout, out_layout,
                     weight_pattern, param_pattern, malformed, fault);
  endfunction
endclass
