// input holds only the zero point, so every term is zero and each output channel
// follows from its parameter record alone
class gw_tb_layer;
  int width;
  int height;
  int channels;
  int out_channels;
  int kernel;
  int stride;
  bit pool;
  bit pad_top;
  bit pad_bottom;
  bit pad_left;
  bit pad_right;
  bit [7:0] zero_point;
  bit [15:0] tag;

  bit [31:0] in_base;
  bit [31:0] out_base;
  bit [31:0] wgt_base;
  bit [31:0] param_base;
  bit [31:0] in_row_pitch;
  bit [31:0] in_ch_pitch;
  bit [31:0] out_row_pitch;
  bit [31:0] out_ch_pitch;

  int conv_height;
  int conv_width;
  int out_height;
  int out_width;
  int groups;
  int chunks;
  int block_bytes;

  bit [7:0] params[][16];
  bit [7:0] value[];
  bit saturates[];

  // failure to plant, one of the error causes or zero for none
  int fault;
  bit [31:0] fault_address;
  int code_fault_channel = -1;
  int record_fault_channel = -1;

  function int kernel_size();
    return kernel == 1 ? 1 : 3;
  endfunction

  function void derive();
    int k = kernel_size();
    conv_height = (height + pad_top + pad_bottom - k) / stride + 1;
    conv_width = (width + pad_left + pad_right - k) / stride + 1;
    if (height + pad_top + pad_bottom < k) conv_height = 0;
    if (width + pad_left + pad_right < k) conv_width = 0;
    out_height = pool ? conv_height / 2 : conv_height;
    out_width = pool ? conv_width / 2 : conv_width;
    groups = (out_channels + 15) / 16;
    case (kernel)
      0: begin
        chunks = (channels + 3) / 4;
        block_bytes = 1152;
      end
      1: begin
        chunks = (channels + 35) / 36;
        block_bytes = 1152;
      end
      default: begin
        chunks = 1;
        block_bytes = 288;
      end
    endcase
  endfunction

  function longint in_bytes();
    return longint'(channels - 1) * in_ch_pitch + longint'(height - 1) * in_row_pitch + width;
  endfunction

  function longint out_bytes();
    return longint'(out_channels - 1) * out_ch_pitch + longint'(out_height - 1) * out_row_pitch +
        out_width;
  endfunction

  function longint wgt_bytes();
    return longint'(groups) * chunks * block_bytes;
  endfunction

  function longint param_bytes();
    return longint'(groups) * 256;
  endfunction

  function void shape(gw_tb_rng rng, int max_side, int max_channels);
    do begin
      kernel = rng.range(0, 2);
      stride = rng.range(1, 2);
      pool = rng.percent(30);
      width = rng.range(1, max_side);
      height = rng.range(1, max_side);
      channels = rng.range(1, max_channels);
      if (kernel == 2) out_channels = channels;
      else out_channels = 16 * rng.range(1, 2);
      if (kernel == 1) {pad_top, pad_bottom, pad_left, pad_right} = 0;
      else {pad_top, pad_bottom, pad_left, pad_right} = 4'(rng.next());
      derive();
    end while (out_height < 1 || out_width < 1);
    zero_point = 8'(rng.next());
  endfunction

  function void pitches(gw_tb_rng rng);
    in_row_pitch = 32'(width + (rng.percent(50) ? 0 : rng.range(1, 40)));
    in_ch_pitch = in_row_pitch * 32'(height) + 32'(rng.percent(50) ? 0 : rng.range(1, 100));
    out_row_pitch = 32'(out_width + (rng.percent(50) ? 0 : rng.range(1, 40)));
    out_ch_pitch = out_row_pitch * 32'(out_height) + 32'(rng.percent(50) ? 0 : rng.range(1, 100));
  endfunction

  function bit [31:0] word(int index);
    case (index)
      0: return in_base;
      1: return out_base;
      2: return wgt_base;
      3: return param_base;
      4: return in_row_pitch;
      5: return in_ch_pitch;
      6: return out_row_pitch;
      7: return out_ch_pitch;
      8: return {6'd0, 10'(height), 6'd0, 10'(width)};
      9: return {5'd0, 11'(out_channels), 5'd0, 11'(channels)};
      10: return {8'd0, zero_point, 4'd0, pad_right, pad_left, pad_bottom, pad_top, 2'd0, pool,
                  stride == 2, 2'd0, 2'(kernel)};
      default: return {16'd0, tag};
    endcase
  endfunction

  function void words(output bit [31:0] list[12]);
    for (int i = 0; i < 12; i++) list[i] = word(i);
  endfunction

  static function bit [7:0] legal_term(gw_tb_rng rng);
    bit [2:0] magnitudes[5] = '{0, 1, 3, 5, 7};
    return {rng.coin(), 1'b0, magnitudes[rng.range(0, 4)], 3'(rng.range(0, 4))};
  endfunction

  static function bit [7:0] illegal_term(gw_tb_rng rng);
    bit [2:0] magnitudes[4] = '{1, 3, 5, 7};
    bit [7:0] term = legal_term(rng);
    case (rng.range(0, 2))
      0: term[6] = 1'b1;
      1: term[5:3] = 3'(2 * rng.range(1, 3));
      default: begin
        term[5:3] = magnitudes[rng.range(0, 3)];
        term[2:0] = 3'(rng.range(5, 7));
      end
    endcase
    return term;
  endfunction

  // whether the code at this index must be zero because it maps past the last channel
  function bit zero_code(int chunk, int group, int index);
    int lane;
    int slot;
    int tap;
    if (kernel == 2) return 16 * group + index / 9 >= channels;
    lane = index / 36;
    slot = (index / 9) % 4;
    tap = index % 9;
    if (kernel == 0) return 4 * chunk + slot >= channels;
    return 36 * chunk + 9 * slot + tap >= channels;
  endfunction

  function void fill_weights(gw_tb_mem memory, gw_tb_rng rng);
    int codes = block_bytes / 2;
    int bad_block = -1;
    int bad_index;
    if (fault == 1) begin
      bad_block = rng.range(0, groups * chunks - 1);
      bad_index = rng.range(0, codes - 1);
      code_fault_channel = 16 * (bad_block / chunks) + bad_index / (kernel == 2 ? 9 : 36);
    end
    for (int group = 0; group < groups; group++) begin
      for (int chunk = 0; chunk < chunks; chunk++) begin
        int block = group * chunks + chunk;
        bit [31:0] address = wgt_base + 32'(block * block_bytes);
        for (int i = 0; i < codes; i++) begin
          bit [15:0] code = 0;
          if (block == bad_block && i == bad_index) begin
            code = rng.coin() ? {illegal_term(rng), legal_term(rng)} :
                {legal_term(rng), illegal_term(rng)};
          end else if (!zero_code(chunk, group, i)) begin
            code = {legal_term(rng), legal_term(rng)};
          end
          memory.write_byte(address + 32'(2 * i), code[7:0]);
          memory.write_byte(address + 32'(2 * i + 1), code[15:8]);
        end
      end
    end
  endfunction

  function void random_record(gw_tb_rng rng, output bit [7:0] record[16]);
    bit [23:0] bias;
    int shift;
    bit [7:0] low;
    bit [7:0] high;
    record = '{default: 0};
    case (rng.range(0, 3))
      0: bias = 24'(rng.range(-200, 200));
      1: bias = 24'(rng.next());
      2: bias = 24'(rng.range(-8, 8));
      default: bias = rng.coin() ? 24'h7f_ffff : 24'h80_0000;
    endcase
    shift = rng.range(0, 31);
    record[0] = bias[7:0];
    record[1] = bias[15:8];
    record[2] = bias[23:16];
    record[3] = 8'(shift);
    for (int t = 0; t < 4; t++)
      record[4+t] = {rng.percent(60), rng.coin(), 1'b0, 5'(rng.range(0, 23))};
    record[8] = 8'(rng.next());
    case (rng.range(0, 2))
      0: begin
        low = 8'h80;
        high = 8'h7f;
      end
      1: begin
        low = 8'h00;
        high = rng.coin() ? 8'h7f : 8'h06;
      end
      default: begin
        low = 8'(rng.range(-128, 0));
        high = 8'(rng.range(0, 127));
      end
    endcase
    record[9] = low;
    record[10] = high;
  endfunction

  static function void requant(bit [7:0] record[16], output bit [7:0] y, output bit saturated);
    bit [23:0] bias_bits = {record[2], record[1], record[0]};
    longint bias = longint'($signed(bias_bits));
    longint scale = 0;
    longint product;
    longint magnitude;
    longint rounded;
    longint v;
    int shift = int'(record[3][4:0]);
    for (int t = 0; t < 4; t++)
      if (record[4+t][7]) begin
        longint term = longint'(1) << record[4+t][4:0];
        scale += record[4+t][6] ? -term : term;
      end
    product = bias * scale;
    if (shift == 0) rounded = product;
    else begin
      magnitude = product < 0 ? -product : product;
      rounded = (magnitude + (longint'(1) << (shift - 1))) >>> shift;
      if (product < 0) rounded = -rounded;
    end
    v = rounded + longint'($signed(record[8]));
    saturated = v < -128 || v > 127;
    if (v < longint'($signed(record[9]))) v = longint'($signed(record[9]));
    if (v > longint'($signed(record[10]))) v = longint'($signed(record[10]));
    y = 8'(v);
  endfunction

  function void fill_params(gw_tb_mem memory, gw_tb_rng rng);
    int records = groups * 16;
    int bad_channel = fault == 2 ? rng.range(0, out_channels - 1) : -1;
    record_fault_channel = bad_channel;
    params = new[records];
    value = new[records];
    saturates = new[records];
    for (int c = 0; c < records; c++) begin
      bit [7:0] record[16];
      random_record(rng, record);
      if (c >= out_channels) begin
        // unused records of a partial group are not checked
        foreach (record[i]) record[i] = 8'(rng.next());
      end
      if (c == bad_channel) begin
        case (rng.range(0, 3))
          0: record[3][7:5] = 3'(rng.range(1, 7));
          1: record[4+rng.range(0, 3)][4:0] = 5'(rng.range(24, 31));
          2: record[11+rng.range(0, 4)] = 8'(rng.range(1, 255));
          default: begin
            record[9] = 8'(rng.range(1, 127));
            record[10] = 8'(rng.range(-128, 0));
          end
        endcase
      end
      params[c] = record;
      requant(record, value[c], saturates[c]);
      foreach (record[i]) memory.write_byte(param_base + 32'(16 * c + i), record[i]);
    end
  endfunction

  function void fill_input(gw_tb_mem memory);
    for (int c = 0; c < channels; c++)
      for (int y = 0; y < height; y++)
        for (int x = 0; x < width; x++)
          memory.write_byte(in_base + 32'(c) * in_ch_pitch + 32'(y) * in_row_pitch + 32'(x),
                            zero_point);
  endfunction

  function longint saturation_count();
    longint count;
    for (int c = 0; c < out_channels; c++) if (saturates[c]) count++;
    return count * (pool ? 4 : 1) * out_height * out_width;
  endfunction

  // Every term is zero, so an output that ran holds its full-run value even from a partial
  // accumulator. Only the channel of an illegal code or a malformed record can count more.
  function longint saturation_bound();
    longint count;
    for (int c = 0; c < out_channels; c++)
      if (saturates[c] || c == code_fault_channel || c == record_fault_channel) count++;
    return count * (pool ? 4 : 1) * out_height * out_width;
  endfunction

  function void expect_output(gw_tb_scoreboard board);
    for (int c = 0; c < out_channels; c++)
      for (int y = 0; y < out_height; y++)
        for (int x = 0; x < out_width; x++)
          board.expect_byte(out_base + 32'(c) * out_ch_pitch + 32'(y) * out_row_pitch + 32'(x),
                            value[c]);
  endfunction

  function string describe();
    string kinds[3] = '{"3x3", "1x1", "depthwise"};
    return $sformatf({"layer %04h: %s W %0d H %0d C %0d Co %0d stride %0d pool %0d pad %0d%0d%0d%0d",
                      " zx %0d in %08h pitches %0d %0d out %08h pitches %0d %0d"}, tag,
                     kinds[kernel], width, height, channels, out_channels, stride, pool, pad_top,
                     pad_bottom, pad_left, pad_right, $signed(zero_point), in_base, in_row_pitch,
                     in_ch_pitch, out_base, out_row_pitch, out_ch_pitch);
  endfunction

  function bit [31:0] out_last();
    return out_base + 32'(out_bytes() - 1);
  endfunction

  function bit [31:0] in_last();
    return in_base + 32'(in_bytes() - 1);
  endfunction
endclass
