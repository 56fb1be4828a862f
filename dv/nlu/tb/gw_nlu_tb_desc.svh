typedef enum int {
  FUNC_SIGMOID,
  FUNC_TANH,
  FUNC_SOFTMAX_C,
  FUNC_SOFTMAX_S
} gw_nlu_tb_func_e;

typedef enum int {
  LAYOUT_PLANAR,
  LAYOUT_ROWS,
  LAYOUT_OTHER
} gw_nlu_tb_layout_e;

class gw_nlu_tb_desc;
  localparam longint One = 64'h10_0000_0000;

  bit [31:0] in_base;
  bit [31:0] out_base;
  bit [31:0] in_row_pitch;
  bit [31:0] in_ch_pitch;
  bit [31:0] out_row_pitch;
  bit [31:0] out_ch_pitch;
  int width;
  int height;
  int channels;
  int func;
  bit out16;
  int q;
  int zx;
  int scale_m;
  int scale_k;
  int zy;
  bit [15:0] tag;

  // staging words as drawn, which may carry reserved bits
  bit [31:0] raw[12];
  bit has_raw;

  function void pack(output bit [31:0] words[12]);
    if (has_raw) begin
      words = raw;
      return;
    end
    words[0] = in_base;
    words[1] = out_base;
    words[2] = in_row_pitch;
    words[3] = in_ch_pitch;
    words[4] = out_row_pitch;
    words[5] = out_ch_pitch;
    words[6] = {6'd0, 10'(height), 6'd0, 10'(width)};
    words[7] = {21'd0, 11'(channels)};
    words[8] = {8'd0, 8'(zx), 3'd0, 5'(q), 3'd0, out16, 1'b0, 3'(func)};
    words[9] = {10'd0, 6'(scale_k), 16'(scale_m)};
    words[10] = {16'd0, 16'(zy)};
    words[11] = {16'd0, tag};
  endfunction

  function void unpack(bit [31:0] words[12]);
    in_base = words[0];
    out_base = words[1];
    in_row_pitch = words[2];
    in_ch_pitch = words[3];
    out_row_pitch = words[4];
    out_ch_pitch = words[5];
    width = int'(words[6][9:0]);
    height = int'(words[6][25:16]);
    channels = int'(words[7][10:0]);
    func = int'(words[8][2:0]);
    out16 = words[8][4];
    q = int'(words[8][12:8]);
    zx = int'($signed(words[8][23:16]));
    scale_m = int'(words[9][15:0]);
    scale_k = int'(words[9][21:16]);
    zy = int'($signed(words[10][15:0]));
    tag = words[11][15:0];
  endfunction

  function int element_bytes();
    return out16 ? 2 : 1;
  endfunction

  function longint in_last();
    return longint'(in_base) + longint'(channels - 1) * in_ch_pitch +
        longint'(height - 1) * in_row_pitch + width - 1;
  endfunction

  function longint out_last();
    return longint'(out_base) + longint'(channels - 1) * out_ch_pitch +
        longint'(height - 1) * out_row_pitch + element_bytes() * width - 1;
  endfunction

  function bit in_place();
    return in_base == out_base && in_row_pitch == out_row_pitch &&
        in_ch_pitch == out_ch_pitch && !out16;
  endfunction

  function bit [31:0] in_address(int c, int y, int x);
    return in_base + 32'(c) * in_ch_pitch + 32'(y) * in_row_pitch + 32'(x);
  endfunction

  function bit [31:0] out_address(int c, int y, int x);
    return out_base + 32'(c) * out_ch_pitch + 32'(y) * out_row_pitch +
        32'(element_bytes() * x);
  endfunction

  function int layout_in();
    if (in_row_pitch == 32'(width) && in_ch_pitch == 32'(height) * in_row_pitch)
      return LAYOUT_PLANAR;
    if (in_ch_pitch == 32'(width) && in_row_pitch == 32'(channels) * in_ch_pitch)
      return LAYOUT_ROWS;
    return LAYOUT_OTHER;
  endfunction

  function int layout_out();
    int row = element_bytes() * width;
    if (out_row_pitch == 32'(row) && out_ch_pitch == 32'(height) * out_row_pitch)
      return LAYOUT_PLANAR;
    if (out_ch_pitch == 32'(row) && out_row_pitch == 32'(channels) * out_ch_pitch)
      return LAYOUT_ROWS;
    return LAYOUT_OTHER;
  endfunction

  function longint in_bytes();
    return in_last() - longint'(in_base) + 1;
  endfunction

  function longint out_bytes();
    return out_last() - longint'(out_base) + 1;
  endfunction

  // input words read once by sigmoid and tanh and three times by softmax
  function longint work();
    longint elements = longint'(width) * height * channels;
    return (func >= FUNC_SOFTMAX_C ? 3 : 1) * elements + elements * element_bytes();
  endfunction

  function bit softmax();
    return func == FUNC_SOFTMAX_C || func == FUNC_SOFTMAX_S;
  endfunction

  function string describe();
    return $sformatf(
        "tag %04h func %0d out16 %0d %0dx%0dx%0d in %08h %0h/%0h out %08h %0h/%0h m %0d k %0d q %0d zx %0d zy %0d",
        tag, func, out16, width, height, channels, in_base, in_row_pitch, in_ch_pitch, out_base,
        out_row_pitch, out_ch_pitch, scale_m, scale_k, q, zx, zy);
  endfunction

  // the specification's ratio stage
  static function int bit_length(longint value);
    int length;
    while (value != 0) begin
      length++;
      value = value >> 1;
    end
    return length;
  endfunction

  function void ratio(longint numerator, longint denominator, bit negative, output int code,
                      output bit saturated);
    int shift = (bit_length(denominator) > 37 ? bit_length(denominator) : 37) - 24;
    longint mantissa = denominator >> shift;
    longint reciprocal = (64'd1 << 48) / mantissa;
    longint scaled = numerator >> (shift - 2);
    longint product = scaled * reciprocal;
    longint rounded = (product + (64'd1 << (49 - q))) >> (50 - q);
    longint value = (negative ? -rounded : rounded) + zy;
    longint low = out16 ? -32768 : -128;
    longint high = out16 ? 32767 : 127;
    saturated = value < low || value > high;
    if (value < low) value = low;
    if (value > high) value = high;
    code = int'(value);
  endfunction

  // Outputs of a descriptor whose scale makes every nonzero distance underflow (M at least 32
  // with K 0), so that each output follows from the sign of x - ZX or from the vector maximum.
  function bit steep();
    return scale_k == 0 && scale_m >= 32;
  endfunction

  function void steep_output(int x, int vector_max, int max_count, output int code,
                             output bit saturated);
    int distance = x - zx;
    case (func)
      FUNC_SIGMOID: begin
        if (distance > 0) ratio(One, One, 0, code, saturated);
        else if (distance == 0) ratio(One, 2 * One, 0, code, saturated);
        else ratio(0, One, 0, code, saturated);
      end
      FUNC_TANH: begin
        if (distance == 0) ratio(0, 2 * One, 0, code, saturated);
        else ratio(One, One, distance < 0, code, saturated);
      end
      default: begin
        ratio(x == vector_max ? One : 0, longint'(max_count) * One, 0, code, saturated);
      end
    endcase
  endfunction
endclass

// an AXI memory whose read check knows this block's descriptors
class gw_nlu_tb_memory extends gw_tb_axi_memory;
  function new(virtual gw_tb_axi_if axi, gw_tb_mem mem, gw_tb_rng random, gw_tb_plan test_plan,
               gw_tb_scoreboard scoreboard);
    super.new(axi, mem, random, test_plan, scoreboard);
  endfunction

  // words that hold an input byte of a pushed descriptor, refused ones included
  virtual function void collect_readable();
    foreach (plan.actions[i]) begin
      gw_nlu_tb_desc desc = new();
      if (plan.actions[i].kind != ACT_DESC) continue;
      desc.unpack(plan.actions[i].words);
      if (desc.width == 0 || desc.width > 512 || desc.height > 512 || desc.channels > 1024) continue;
      for (int c = 0; c < desc.channels; c++)
        for (int y = 0; y < desc.height; y++) begin
          longint start = longint'(desc.in_base) + longint'(c) * desc.in_ch_pitch +
              longint'(y) * desc.in_row_pitch;
          mark_words(start, start + desc.width - 1);
        end
    end
    gw_tb_log::info($sformatf("reads checked against %0d readable words", readable.size()));
  endfunction
endclass

// expected outputs of a steep descriptor from the input in memory, or from the expected output
// of an earlier descriptor where it reads one
function automatic longint gw_nlu_tb_expect_steep(gw_nlu_tb_desc desc, gw_tb_mem memory,
                                                  gw_tb_scoreboard board);
  int vectors = desc.func == FUNC_SOFTMAX_S ? desc.channels : desc.height * desc.width;
  int size = desc.func == FUNC_SOFTMAX_S ? desc.height * desc.width : desc.channels;
  longint saturated;
  for (int v = 0; v < vectors; v++) begin
    int codes[$];
    bit [31:0] places[$];
    int vector_max = -128;
    int max_count;
    for (int i = 0; i < size; i++) begin
      int c = desc.func == FUNC_SOFTMAX_S ? v : i;
      int y = desc.func == FUNC_SOFTMAX_S ? i / desc.width : v / desc.width;
      int x = desc.func == FUNC_SOFTMAX_S ? i % desc.width : v % desc.width;
      bit [31:0] address = desc.in_address(c, y, x);
      bit [7:0] value = board.expected.exists(address) ? board.expected[address] :
          memory.read_byte(address);
      codes.push_back(int'($signed(value)));
      places.push_back(desc.out_address(c, y, x));
    end
    foreach (codes[i]) begin
      if (codes[i] > vector_max) begin
        vector_max = codes[i];
        max_count = 0;
      end
      if (codes[i] == vector_max) max_count++;
    end
    foreach (codes[i]) begin
      int code;
      bit saturation;
      desc.steep_output(codes[i], vector_max, max_count, code, saturation);
      saturated += longint'(saturation);
      board.expect_byte(places[i], 8'(code));
      if (desc.out16) board.expect_byte(places[i] + 1, 8'(code >> 8));
    end
  end
  return saturated;
endfunction
