typedef enum int {
  SEG_CLEAN,
  SEG_QUEUE_FULL,
  SEG_CHAIN,
  SEG_ERROR,
  SEG_ABORT,
  SEG_RESET,
  SEG_IDLE_ABORT,
  SEG_CHAIN_ERROR,
  SEG_CHAIN_ABORT,
  SEG_CHAIN_RESET,
  SEG_RESUME
} gw_tb_segment_e;

class gw_tb_rand_segment;
  rand int kind;
  rand int count;
  rand int delay;
  rand int chain;
  rand int fault;
  rand int second_fault;
  rand int in_burst;

  constraint kind_c {
    kind inside {[SEG_CLEAN : SEG_CHAIN_RESET]};
    kind dist {
      SEG_CLEAN := 6,
      SEG_QUEUE_FULL := 1,
      SEG_CHAIN := 4,
      SEG_ERROR := 3,
      SEG_ABORT := 2,
      SEG_RESET := 2,
      SEG_IDLE_ABORT := 1,
      SEG_CHAIN_ERROR := 3,
      SEG_CHAIN_ABORT := 2,
      SEG_CHAIN_RESET := 1
    };
  }

  constraint count_c {
    kind == SEG_CLEAN -> count inside {[1 : 5]};
    kind == SEG_QUEUE_FULL -> count inside {[9 : 11]};
    kind inside {SEG_CHAIN, SEG_CHAIN_ERROR, SEG_CHAIN_ABORT, SEG_CHAIN_RESET} ->
        count inside {[2 : 3], [8 : 10]};
    kind inside {SEG_CHAIN, SEG_CHAIN_ERROR, SEG_CHAIN_ABORT} ->
        count dist {[2 : 3] :/ 6, [8 : 10] :/ 1};
    // the testbench drops the records of a reset segment, so none may be popped for a push
    kind == SEG_CHAIN_RESET -> count dist {[2 : 3] :/ 6, 8 := 1};
    kind == SEG_CHAIN_RESET -> count <= 8;
    kind inside {SEG_ERROR, SEG_ABORT, SEG_RESET} -> count inside {[1 : 4]};
    kind == SEG_IDLE_ABORT -> count == 1;
  }

  // abort and reset points in cycles after the last push
  constraint delay_c {
    delay inside {[0 : 6000]};
    delay dist {[0 : 40] :/ 3, [41 : 600] :/ 4, [601 : 6000] :/ 3};
  }

  // chain 0 exact, 1 concatenated, 2 sliced by channel, 3 sliced by row, 4 output over an
  // earlier layer's input
  constraint chain_c {
    chain inside {[0 : 4]};
    chain dist {0 := 3, 1 := 2, 2 := 1, 3 := 1, 4 := 2};
    in_burst inside {[0 : 1]};
  }

  // fault 0 weight code, 1 record, 2 to 5 SLVERR or DECERR on input, weights, records, output
  constraint fault_c {
    fault inside {[0 : 5]};
    fault dist {0 := 2, 1 := 2, [2 : 5] :/ 4};
    second_fault inside {[0 : 1]};
    second_fault dist {0 := 3, 1 := 1};
  }
endclass

class gw_tb_rand_seq;
  localparam longint WorkLimit = 24000;
  localparam longint QueueWorkLimit = 1500;
  localparam longint LongChainWorkLimit = 3000;

  gw_tb_rng rng;
  gw_tb_rand_segment segment;
  int seed;
  string lines[$];
  bit [7:0] image[bit [31:0]];
  bit [31:0] next_free = 32'h2000_0000;
  bit [32:0] top_free = 33'h1_0000_0000;
  int layer_count;
  int refused_count;
  int segment_count[int];
  bit [15:0] next_tag;

  // layers of the current chain, and the positions in it that get a planted fault
  gw_tb_rand_layer chain_layers[$];
  int fault_position = -1;
  int fault_kind;
  int later_position = -1;
  int later_kind;
  longint chain_limit = WorkLimit;

  function new(int run_seed);
    seed = run_seed;
    rng = new(longint'(run_seed) * 7919 + 17);
    segment = new();
    segment.srandom(run_seed);
  endfunction

  // allocation keeps 48 bytes between tensors so that no two share a 16-byte word
  function bit [31:0] allocate(longint size, bit page_aligned = 0);
    bit [31:0] base = next_free + 32'd48;
    // a few tensors are placed downwards from the top, the first ending on byte 0xFFFF_FFFF
    if (!page_aligned && rng.percent(4)) begin
      top_free -= 33'(size);
      base = 32'(top_free);
      top_free -= 33'd48;
      return base;
    end
    if (page_aligned) base = (base + 32'hfff) & ~32'hfff;
    else begin
      case (rng.range(0, 9))
        0, 1: base = (base + 32'hf) & ~32'hf;
        2: base = (base + 32'hfff) & ~32'hfff;
        3: base = ((base | 32'hfff) + 1) - 32'(rng.range(1, 48));
        default: base += 32'(rng.range(0, 300));
      endcase
    end
    next_free = base + 32'(size);
    return base;
  endfunction

  // payloads

  function void put(bit [31:0] address, bit [7:0] value);
    image[address] = value;
  endfunction

  function bit [7:0] input_value(gw_tb_rand_layer layer);
    case (layer.input_pattern)
      1: return rng.coin() ? 8'h80 : 8'h7f;
      2: return 8'(layer.zero_point + rng.range(-3, 3));
      default: return 8'(rng.next());
    endcase
  endfunction

  function void fill_input(gw_tb_rand_layer layer);
    for (int c = 0; c < layer.channels; c++)
      for (int y = 0; y < layer.height; y++) begin
        bit [31:0] row = layer.in_base + 32'(c) * layer.in_ch_pitch + 32'(y) * layer.in_row_pitch;
        for (int x = 0; x < layer.width; x++) put(row + 32'(x), input_value(layer));
      end
  endfunction

  function bit [7:0] term(int magnitude, int exponent, bit negative);
    return {negative, 1'b0, 3'(magnitude), 3'(exponent)};
  endfunction

  function bit [7:0] random_term();
    int magnitudes[5] = '{0, 1, 3, 5, 7};
    return term(magnitudes[rng.range(0, 4)], rng.range(0, 4), rng.coin());
  endfunction

  function bit [15:0] legal_code(int pattern);
    bit [7:0] first;
    case (pattern)
      1: begin
        bit negative = rng.coin();
        return {term(7, 4, negative), term(7, 4, negative)};
      end
      2: begin
        if (rng.percent(40)) return {random_term(), random_term()};
        first = random_term();
        return {first ^ 8'h80, first};
      end
      3: return {term(rng.range(0, 1), 0, rng.coin()), term(rng.range(0, 1), 0, rng.coin())};
      default: return {random_term(), random_term()};
    endcase
  endfunction

  function bit [7:0] illegal_term();
    bit [7:0] value = random_term();
    case (rng.range(0, 2))
      0: value[6] = 1'b1;
      1: value[5:3] = 3'(2 * rng.range(1, 3));
      default: begin
        value[5:3] = 3'(2 * rng.range(0, 3) + 1);
        value[2:0] = 3'(rng.range(5, 7));
      end
    endcase
    return value;
  endfunction

  // whether blob code i of block (group, chunk) maps past the last input channel
  function bit zero_code(gw_tb_rand_layer layer, int group, int chunk, int index);
    int slot = (index / 9) % 4;
    int tap = index % 9;
    if (layer.kernel == 2) return TbLanes * group + index / 9 >= layer.channels;
    if (layer.kernel == 0) return 4 * chunk + slot >= layer.channels;
    return 36 * chunk + 9 * slot + tap >= layer.channels;
  endfunction

  function void fill_weights(gw_tb_rand_layer layer);
    int groups = (layer.out_channels + TbLanes - 1) / TbLanes;
    int codes = layer.block_bytes / 2;
    int bad = layer.fault == 1 ? rng.range(0, groups * layer.chunks * codes - 1) : -1;
    for (int group = 0; group < groups; group++)
      for (int chunk = 0; chunk < layer.chunks; chunk++) begin
        int block = group * layer.chunks + chunk;
        bit [31:0] address = layer.wgt_base + 32'(block * layer.block_bytes);
        for (int i = 0; i < codes; i++) begin
          bit [15:0] code = 0;
          if (block * codes + i == bad)
            code = rng.coin() ? {illegal_term(), random_term()} : {random_term(), illegal_term()};
          else if (!zero_code(layer, group, chunk, i)) code = legal_code(layer.weight_pattern);
          put(address + 32'(2 * i), code[7:0]);
          put(address + 32'(2 * i + 1), code[15:8]);
        end
      end
  endfunction

  // rough size of the accumulators, used to place the scale and shift
  function int spread_bits(gw_tb_rand_layer layer);
    real terms = layer.kernel == 0 ? 9.0 * layer.channels : layer.kernel == 1 ? layer.channels : 9.0;
    real weight = layer.weight_pattern == 1 ? 224.0 : layer.weight_pattern == 3 ? 1.0 : 48.0;
    real activation = layer.input_pattern == 1 ? 128.0 : layer.input_pattern == 2 ? 2.5 : 74.0;
    real spread = $sqrt(terms) * weight * activation + 1.0;
    return int'($ln(spread) / $ln(2.0));
  endfunction

  function void random_record(gw_tb_rand_layer layer, output bit [7:0] record[16]);
    int shift;
    int exponent;
    int bias;
    int zy = rng.percent(50) ? rng.range(-10, 10) : rng.range(-128, 127);
    int low = -128;
    int high = 127;
    int used = 0;
    record = '{default: 0};
    case (layer.param_pattern)
      // exact halves: one term 2^a and shift a + 1 or more
      1: begin
        exponent = rng.range(0, 3);
        record[4] = {1'b1, 1'b0, 1'b0, 5'(exponent)};
        shift = exponent + rng.range(1, 3);
        bias = rng.range(-8, 8);
      end
      // large scales that drive most outputs out of range
      2: begin
        for (int t = 0; t < 4; t++)
          if (t == 0 || rng.coin()) record[4+t] = {1'b1, rng.coin(), 1'b0, 5'(rng.range(16, 23))};
        shift = rng.range(0, 6);
        bias = rng.range(-100000, 100000);
      end
      3: begin
        record[4] = {1'b1, rng.percent(20), 1'b0, 5'(rng.range(0, 2))};
        shift = 0;
        bias = rng.range(-64, 64);
      end
      4: begin
        record[4] = {1'b1, 1'b0, 1'b0, 5'(23)};
        for (int t = 1; t < 4; t++)
          if (rng.coin()) record[4+t] = {1'b1, rng.coin(), 1'b0, 5'(rng.range(0, 22))};
        shift = 31;
        bias = rng.range(-8388608, 8388607);
      end
      default: begin
        exponent = rng.range(0, 12);
        record[4+rng.range(0, 3)] = {1'b1, rng.percent(10), 1'b0, 5'(exponent)};
        for (int t = 0; t < 4; t++)
          if (record[4+t] == 0 && rng.percent(30))
            record[4+t] = {1'b1, rng.coin(), 1'b0, 5'(rng.range(0, exponent))};
        shift = spread_bits(layer) + exponent - 5 + rng.range(-2, 2);
        if (shift < 0) shift = 0;
        if (shift > 31) shift = 31;
        bias = rng.percent(10) ? (rng.coin() ? 8388607 : -8388608) : rng.range(-2000, 2000);
      end
    endcase

    // disabled terms may still carry any exponent up to 23
    for (int t = 0; t < 4; t++)
      if (record[4+t] == 0 && rng.percent(20)) record[4+t] = {2'b00, 1'b0, 5'(rng.range(0, 23))};
    case (layer.clamp_style)
      1: low = 0;
      2: begin
        low = 0;
        high = 6;
      end
      3: begin
        low = rng.range(-40, 10);
        high = low + rng.range(0, 40);
      end
      default: ;
    endcase
    record[0] = 8'(bias);
    record[1] = 8'(bias >> 8);
    record[2] = 8'(bias >> 16);
    record[3] = 8'(shift);
    record[8] = 8'(zy);
    record[9] = 8'(low);
    record[10] = 8'(high);
  endfunction

  function void break_record(ref bit [7:0] record[16]);
    case (rng.range(0, 5))
      0: record[3][7:5] = 3'(rng.range(1, 7));
      1: record[4+rng.range(0, 3)][5] = 1'b1;
      2: record[4+rng.range(0, 3)] = {1'b1, rng.coin(), 1'b0, 5'(rng.range(24, 31))};
      3: record[4+rng.range(0, 3)] = {2'b00, 1'b0, 5'(rng.range(24, 31))};
      4: begin
        record[9] = 8'(rng.range(1, 127));
        record[10] = 8'(rng.range(-128, 0));
      end
      default: record[11+rng.range(0, 4)] = 8'(rng.range(1, 255));
    endcase
  endfunction

  function void fill_params(gw_tb_rand_layer layer);
    int records = TbLanes * ((layer.out_channels + TbLanes - 1) / TbLanes);
    int bad = layer.fault == 2 ? rng.range(0, layer.out_channels - 1) : -1;
    for (int c = 0; c < records; c++) begin
      bit [7:0] record[16];
      random_record(layer, record);
      // records of a partial group past the last channel are read but never checked
      if (c >= layer.out_channels) foreach (record[i]) record[i] = 8'(rng.next());
      if (c == bad) break_record(record);
      foreach (record[i]) put(layer.param_base + 32'(16 * c + i), record[i]);
    end
  endfunction

  // layers

  function gw_tb_rand_layer new_layer(bit allow_malformed = 0);
    gw_tb_rand_layer layer = new(rng);
    layer.srandom(rng.next());
    if (allow_malformed && rng.percent(12)) layer.malformed = rng.range(3, 9);
    return layer;
  endfunction

  // solve the descriptor, redrawn while its work is above the limit
  function bit solve_fields(gw_tb_rand_layer layer, longint limit = WorkLimit);
    for (int attempt = 0; attempt < 40; attempt++) begin
      if (!layer.randomize()) begin
        gw_tb_log::error($sformatf("layer %0d of seed %0d not solved", layer_count, seed));
        return 0;
      end
      layer.place_output();
      if (layer.work() <= limit) return 1;
    end
    gw_tb_log::error($sformatf("layer %0d of seed %0d above %0d work in 40 draws", layer_count,
                               seed, limit));
    return 0;
  endfunction

  function void place(gw_tb_rand_layer layer, bit place_output = 1, bit place_input = 1);
    layer.tag = next_tag++;
    if (!layer.produced_input && place_input) layer.in_base = allocate(layer.in_bytes());
    layer.wgt_base = allocate(layer.wgt_bytes());
    layer.param_base = allocate(layer.param_bytes());
    if (place_output) layer.out_base = allocate(layer.out_bytes(), layer.profile == PROFILE_BURST);
  endfunction

  function void fill(gw_tb_rand_layer layer);
    if (!layer.produced_input) fill_input(layer);
    fill_weights(layer);
    fill_params(layer);
  endfunction

  function void emit(gw_tb_rand_layer layer);
    string text = "desc";
    layer.pack();
    if (layer.malformed != 0) begin
      layer.break_words();
      refused_count++;
    end
    foreach (layer.words[i]) text = {text, $sformatf(" %0h", layer.words[i])};
    lines.push_back($sformatf("# %s", layer.describe()));
    lines.push_back(text);
    layer_count++;
  endfunction

  // one independent layer, drawn, placed, filled and pushed
  function gw_tb_rand_layer independent(bit allow_malformed, longint limit = WorkLimit);
    gw_tb_rand_layer layer = new_layer(allow_malformed);
    if (!solve_fields(layer, limit)) return null;
    place(layer);
    if (layer.malformed == 0) fill(layer);
    emit(layer);
    return layer;
  endfunction

  function gw_tb_rand_layer consumer(int width, int height, int channels, bit [31:0] base,
                                     bit [31:0] row_pitch, bit [31:0] ch_pitch);
    gw_tb_rand_layer layer = new_layer();
    layer.fixed_width = width;
    layer.fixed_height = height;
    layer.fixed_channels = channels;
    layer.produced_input = 1;
    layer.in_base = base;
    layer.in_row_pitch = row_pitch;
    layer.in_ch_pitch = ch_pitch;
    if (!solve_fields(layer, chain_limit)) return null;
    place(layer);
    chain_layer(layer);
    return layer;
  endfunction

  // fill and push a layer of a chain, with its fault when it sits at a fault position
  function void chain_layer(gw_tb_rand_layer layer);
    int position = chain_layers.size();
    int kind = position == fault_position ? fault_kind : position == later_position ? later_kind :
        -1;
    if (kind inside {0, 1}) layer.fault = kind + 1;
    fill(layer);
    emit(layer);
    if (kind >= 2) error_range(layer, kind);
    chain_layers.push_back(layer);
  endfunction

  function gw_tb_rand_layer chain_start();
    gw_tb_rand_layer layer = new_layer();
    if (!solve_fields(layer, chain_limit)) return null;
    place(layer);
    chain_layer(layer);
    return layer;
  endfunction

  function int chain_length();
    case (segment.chain)
      0: return segment.count;
      1: return 3;
      default: return 2;
    endcase
  endfunction

  function void chain_segment();
    gw_tb_rand_layer producer;
    gw_tb_rand_layer second;
    gw_tb_rand_layer reader;
    chain_layers.delete();
    // a chain of eight or more layers fills every queue slot, so its layers are kept short
    chain_limit = chain_length() > 3 ? LongChainWorkLimit : WorkLimit;
    case (segment.chain)
      // exact chain of two or three layers, or of eight to ten
      0: begin
        producer = chain_start();
        for (int i = 1; i < segment.count && producer != null; i++)
          producer = consumer(producer.out_width, producer.out_height, producer.out_channels,
                              producer.out_base, producer.out_row_pitch, producer.out_ch_pitch);
      end

      // two producers write the channel halves of one tensor
      1: begin
        int total;
        bit [31:0] row_pitch;
        bit [31:0] ch_pitch;
        bit [31:0] base;
        producer = new_layer();
        if (!solve_fields(producer)) return;
        second = new_layer();
        second.fixed_width = producer.width;
        second.fixed_height = producer.height;
        second.fixed_kernel = producer.kernel;
        second.fixed_stride = producer.stride;
        second.fixed_pool = producer.pool;
        second.fixed_pads = producer.pad_top | producer.pad_bottom << 1 | producer.pad_left << 2 |
            producer.pad_right << 3;
        if (!solve_fields(second)) return;
        total = producer.out_channels + second.out_channels;
        producer.layout(producer.out_layout, producer.out_width, producer.out_height, total,
                        row_pitch, ch_pitch);
        base = allocate(longint'(total - 1) * ch_pitch +
                        longint'(producer.out_height - 1) * row_pitch + producer.out_width);
        producer.out_row_pitch = row_pitch;
        producer.out_ch_pitch = ch_pitch;
        producer.out_base = base;
        second.out_row_pitch = row_pitch;
        second.out_ch_pitch = ch_pitch;
        second.out_base = base + 32'(producer.out_channels) * ch_pitch;
        place(producer, 0);
        chain_layer(producer);
        place(second, 0);
        chain_layer(second);
        if (total <= 1024)
          reader = consumer(producer.out_width, producer.out_height, total, base, row_pitch,
                            ch_pitch);
      end

      // the second layer writes over the first one's input once it has been read
      4: begin
        longint size;
        bit [31:0] base;
        producer = new_layer();
        if (!solve_fields(producer)) return;
        second = new_layer();
        if (!solve_fields(second)) return;
        size = producer.in_bytes() > second.out_bytes() ? producer.in_bytes() : second.out_bytes();
        base = allocate(size + 16);
        producer.in_base = base;
        place(producer, 1, 0);
        chain_layer(producer);
        place(second, 0);
        second.out_base = base + 32'(rng.range(0, 16));
        chain_layer(second);
      end

      // a reader of some channels or some rows of the output
      default: begin
        int first;
        producer = chain_start();
        if (producer == null) return;
        if (segment.chain == 2 || producer.out_height == 1) begin
          first = rng.range(0, producer.out_channels - 1);
          reader = consumer(producer.out_width, producer.out_height,
                            rng.range(1, producer.out_channels - first),
                            producer.out_base + 32'(first) * producer.out_ch_pitch,
                            producer.out_row_pitch, producer.out_ch_pitch);
        end else begin
          first = rng.range(0, producer.out_height - 1);
          reader = consumer(producer.out_width, rng.range(1, producer.out_height - first),
                            producer.out_channels,
                            producer.out_base + 32'(first) * producer.out_row_pitch,
                            producer.out_row_pitch, producer.out_ch_pitch);
        end
      end
    endcase
  endfunction

  // an input row or column that some written output reads, because stride 2 and pooling can
  // leave the last ones unread
  function int used_input(int outputs, int pad, int size, int stride, int kernel_size);
    for (int attempt = 0; attempt < 20; attempt++) begin
      int position = stride * rng.range(0, outputs - 1) - pad + rng.range(0, kernel_size - 1);
      if (position >= 0 && position < size) return position;
    end
    return 0;
  endfunction

  // the last input row or column that some written output reads
  function int last_input(int outputs, int pad, int size, int stride, int kernel_size);
    int position = stride * (outputs - 1) - pad + kernel_size - 1;
    return position < size - 1 ? position : size - 1;
  endfunction

  // an error byte at the first or the last byte of the tensor in half of the cases
  function void error_range(gw_tb_rand_layer layer, int kind);
    bit [31:0] address;
    string response = rng.coin() ? "slverr" : "decerr";
    string direction = "read";
    int rows = layer.pool ? 2 * layer.out_height : layer.out_height;
    int columns = layer.pool ? 2 * layer.out_width : layer.out_width;
    int place = rng.range(0, 3);
    case (kind)
      2: begin
        int channel = rng.range(0, layer.channels - 1);
        int row = used_input(rows, layer.pad_top, layer.height, layer.stride, layer.kernel_size());
        int column = used_input(columns, layer.pad_left, layer.width, layer.stride,
                                layer.kernel_size());
        if (place == 0) begin
          channel = 0;
          row = 0;
          column = 0;
        end else if (place == 1) begin
          channel = layer.channels - 1;
          row = last_input(rows, layer.pad_top, layer.height, layer.stride, layer.kernel_size());
          column = last_input(columns, layer.pad_left, layer.width, layer.stride,
                              layer.kernel_size());
        end
        address = layer.in_base + 32'(channel) * layer.in_ch_pitch +
            32'(row) * layer.in_row_pitch + 32'(column);
      end
      3: begin
        int offset = rng.range(0, int'(layer.wgt_bytes()) - 1);
        if (place == 0) offset = 0;
        else if (place == 1) offset = int'(layer.wgt_bytes()) - 1;
        address = layer.wgt_base + 32'(offset);
      end
      4: begin
        int offset = rng.range(0, int'(layer.param_bytes()) - 1);
        if (place == 0) offset = 0;
        else if (place == 1) offset = int'(layer.param_bytes()) - 1;
        address = layer.param_base + 32'(offset);
      end
      default: begin
        int channel = rng.range(0, layer.out_channels - 1);
        int row = rng.range(0, layer.out_height - 1);
        int column = rng.range(0, layer.out_width - 1);
        if (place == 0) begin
          channel = 0;
          row = 0;
          column = 0;
        end else if (place == 1) begin
          channel = layer.out_channels - 1;
          row = layer.out_height - 1;
          column = layer.out_width - 1;
        end
        address = layer.out_base + 32'(channel) * layer.out_ch_pitch +
            32'(row) * layer.out_row_pitch + 32'(column);
        direction = "write";
      end
    endcase
    lines.push_back($sformatf("error %0h %0h %s %s", address, address, direction, response));
  endfunction

  function void error_segment();
    gw_tb_rand_layer layers[$];
    int target = rng.range(0, segment.count - 1);
    int later = segment.second_fault && target + 1 < segment.count ?
        rng.range(target + 1, segment.count - 1) : -1;
    for (int i = 0; i < segment.count; i++) begin
      gw_tb_rand_layer layer = new_layer();
      int kind = i == target ? segment.fault : i == later ? rng.range(0, 5) : -1;
      if (!solve_fields(layer)) continue;
      place(layer);
      if (kind inside {0, 1}) layer.fault = kind + 1;
      fill(layer);
      emit(layer);
      if (kind >= 2) error_range(layer, kind);
    end
  endfunction

  // a chain with one fault in a producer or a consumer, and sometimes a second in a later layer
  function void chain_error_segment();
    int length = chain_length();
    fault_position = rng.range(0, length - 1);
    fault_kind = segment.fault;
    if (segment.second_fault && fault_position + 1 < length) begin
      later_position = rng.range(fault_position + 1, length - 1);
      later_kind = rng.range(0, 5);
    end
    chain_segment();
    fault_position = -1;
    later_position = -1;
  endfunction

  // the aborted chain pushed again with fresh weights and records, so that every layer reads
  // and writes the tensors the aborted layers were using and gets new values into them
  function void resume_segment();
    segment_count[SEG_RESUME]++;
    lines.push_back($sformatf("# segment %0d count %0d delay 0", SEG_RESUME, chain_layers.size()));
    foreach (chain_layers[i]) begin
      gw_tb_rand_layer layer = chain_layers[i];
      layer.tag = next_tag++;
      layer.fault = 0;
      layer.wgt_base = allocate(layer.wgt_bytes());
      layer.param_base = allocate(layer.param_bytes());
      fill_weights(layer);
      fill_params(layer);
      emit(layer);
    end
    if (rng.coin()) void'(independent(0));
  endfunction

  function void draw(int layer_target);
    int latency = rng.range(0, 2);
    lines.push_back($sformatf("seed %0d", seed));
    lines.push_back($sformatf("# lanes %0d", TbLanes));
    case (latency)
      0: lines.push_back("rd_latency 1 40");
      1: lines.push_back("rd_latency 20 120");
      default: lines.push_back("rd_latency 50 300");
    endcase
    case (latency)
      0: lines.push_back("wr_latency 1 40");
      1: lines.push_back("wr_latency 20 120");
      default: lines.push_back("wr_latency 50 300");
    endcase
    lines.push_back($sformatf("stall %0d", rng.range(0, 2) * 5));

    while (layer_count < layer_target) begin
      if (!segment.randomize()) begin
        gw_tb_log::error($sformatf("segment after layer %0d of seed %0d not solved", layer_count,
                                   seed));
        break;
      end
      segment_count[segment.kind]++;
      lines.push_back($sformatf("# segment %0d count %0d delay %0d", segment.kind, segment.count,
                                segment.delay));
      case (segment.kind)
        SEG_CLEAN: repeat (segment.count) void'(independent(1));
        SEG_QUEUE_FULL: repeat (segment.count) void'(independent(1, QueueWorkLimit));
        SEG_CHAIN: chain_segment();
        SEG_ERROR: error_segment();
        SEG_ABORT: begin
          repeat (segment.count) void'(independent(0));
          if (segment.chain == 0)
            lines.push_back($sformatf("abort_in_burst %0d", segment.delay % 1000));
          else lines.push_back($sformatf("abort_at %0d", segment.delay));
        end
        SEG_RESET: begin
          repeat (segment.count) void'(independent(0));
          lines.push_back($sformatf("reset_at %0d", segment.delay));
        end
        SEG_IDLE_ABORT: begin
          lines.push_back("abort_at 0");
          void'(independent(0, QueueWorkLimit));
        end
        SEG_CHAIN_ERROR: chain_error_segment();
        SEG_CHAIN_ABORT: begin
          // the chain runs again after the abort, so its first layer's input must stay intact
          if (segment.chain == 4) segment.chain = rng.range(0, 3);
          chain_segment();
          if (segment.in_burst)
            lines.push_back($sformatf("abort_in_burst %0d", segment.delay % 1000));
          else lines.push_back($sformatf("abort_at %0d", segment.delay));
          lines.push_back("wait_idle");
          resume_segment();
        end
        default: begin
          chain_segment();
          lines.push_back($sformatf("reset_at %0d", segment.delay));
        end
      endcase
      if (!(segment.kind inside {SEG_RESET, SEG_CHAIN_RESET})) lines.push_back("wait_idle");
    end
  endfunction

  function bit write(string path);
    int fd = $fopen(path, "w");
    bit [31:0] address;
    bit [31:0] start;
    string text;
    int length;
    if (fd == 0) return 0;
    foreach (lines[i]) $fdisplay(fd, "%s", lines[i]);

    // memory in runs of at most 256 bytes
    if (image.first(address)) begin
      start = address;
      text = "";
      length = 0;
      do begin
        if (length > 0 && (address != start + 32'(length) || length == 256)) begin
          $fdisplay(fd, "mem %0h %s", start, text);
          start = address;
          text = "";
          length = 0;
        end
        text = {text, $sformatf("%02h", image[address])};
        length++;
      end while (image.next(address));
      $fdisplay(fd, "mem %0h %s", start, text);
    end
    $fclose(fd);
    return 1;
  endfunction
endclass
