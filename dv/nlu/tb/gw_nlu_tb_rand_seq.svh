class gw_nlu_tb_rand_segment;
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
      SEG_ABORT := 3,
      SEG_RESET := 2,
      SEG_IDLE_ABORT := 1,
      SEG_CHAIN_ERROR := 2,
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
    // no record may be popped for a push before a reset
    kind == SEG_CHAIN_RESET -> count <= 8;
    kind inside {SEG_ERROR, SEG_ABORT, SEG_RESET} -> count inside {[1 : 4]};
    kind == SEG_IDLE_ABORT -> count == 1;
  }

  constraint delay_c {
    delay inside {[0 : 4000]};
    delay dist {[0 : 40] :/ 3, [41 : 600] :/ 4, [601 : 4000] :/ 3};
  }

  // chain 0 reads the previous output, 1 runs in place on it, 2 writes over the previous input,
  // 3 reads some channels or rows of the previous output
  constraint chain_c {
    chain inside {[0 : 3]};
    chain dist {0 := 4, 1 := 2, 2 := 2, 3 := 2};
    in_burst inside {[0 : 1]};
  }

  // fault 0 read error, 1 write error, each SLVERR or DECERR
  constraint fault_c {
    fault inside {[0 : 3]};
    second_fault inside {[0 : 1]};
    second_fault dist {0 := 3, 1 := 1};
  }
endclass

class gw_nlu_tb_rand_seq;
  localparam longint QueueWorkLimit = 600;
  localparam longint LongChainWorkLimit = 1200;

  gw_tb_rng rng;
  gw_nlu_tb_rand_segment segment;
  gw_nlu_tb_rand_desc chooser;
  int seed;
  string lines[$];
  bit [7:0] image[bit [31:0]];
  bit [31:0] next_free = 32'h2000_0000;
  bit [32:0] top_free = 33'h1_0000_0000;
  int desc_count;
  int refused_count;
  bit [15:0] next_tag;
  gw_nlu_tb_desc chain_descs[$];

  function new(int run_seed);
    seed = run_seed;
    rng = new(longint'(run_seed) * 7919 + 29);
    segment = new();
    segment.srandom(run_seed);
    chooser = new(rng);
    chooser.srandom(run_seed + 1);
  endfunction

  // tensors are 48 bytes apart, so that no two share a 16-byte word
  function bit [31:0] allocate(longint size);
    bit [31:0] base = next_free + 32'd48;
    if (rng.percent(4) && top_free > 33'h1_0000_0000 - 33'h10_0000) begin
      top_free -= 33'(size);
      base = 32'(top_free);
      top_free -= 33'd48;
      return base;
    end
    case (rng.range(0, 9))
      0, 1: base = (base + 32'hf) & ~32'hf;
      2: base = (base + 32'hfff) & ~32'hfff;
      3: base = ((base | 32'hfff) + 1) - 32'(rng.range(1, 48));
      default: base += 32'(rng.range(0, 300));
    endcase
    next_free = base + 32'(size);
    return base;
  endfunction

  function void fill_input(gw_nlu_tb_desc desc);
    for (int c = 0; c < desc.channels; c++)
      for (int y = 0; y < desc.height; y++)
        for (int x = 0; x < desc.width; x++) image[desc.in_address(c, y, x)] = chooser.input_value();
  endfunction

  function void emit(gw_nlu_tb_desc desc);
    bit [31:0] words[12];
    desc.pack(words);
    lines.push_back($sformatf("desc %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h %0h", words[0],
                              words[1], words[2], words[3], words[4], words[5], words[6], words[7],
                              words[8], words[9], words[10], words[11]));
    desc_count++;
  endfunction

  function gw_nlu_tb_desc choose(longint limit, int width = 0, int height = 0, int channels = 0);
    chooser.work_limit = int'(limit);
    chooser.fixed_width = width;
    chooser.fixed_height = height;
    chooser.fixed_channels = channels;
    if (!chooser.randomize()) begin
      gw_tb_log::error($sformatf("descriptor %0d of seed %0d not solved", desc_count, seed));
      return null;
    end
    chooser.desc.tag = next_tag++;
    return chooser.desc;
  endfunction

  function gw_nlu_tb_desc independent(bit allow_malformed, longint limit = 6000);
    gw_nlu_tb_desc desc = choose(limit);
    if (desc == null) return null;
    desc.in_base = allocate(desc.in_bytes());
    desc.out_base = chooser.in_place ? desc.in_base : allocate(desc.out_bytes());
    if (allow_malformed && rng.percent(12)) begin
      break_desc(desc, rng.range(3, 9));
      refused_count++;
    end else begin
      fill_input(desc);
    end
    emit(desc);
    return desc;
  endfunction

  // a descriptor broken for one push check, passing the checks before it
  function void break_desc(gw_nlu_tb_desc desc, int check);
    bit [31:0] words[12];
    case (check)
      6: case (rng.range(0, 2))
        0: desc.scale_m = 0;
        1: desc.scale_k = rng.range(32, 63);
        default: desc.q = rng.range(16, 31);
      endcase
      7: begin
        desc.out16 = 0;
        desc.zy = rng.coin() ? rng.range(128, 32767) : rng.range(-32768, -129);
      end
      8: begin
        if (rng.coin()) desc.in_base = 32'hffff_ffff - 32'(desc.in_bytes()) + 32'(rng.range(2, 40));
        else desc.out_base = 32'hffff_ffff - 32'(desc.out_bytes()) + 32'(rng.range(2, 40));
      end
      9: begin
        desc.out_base = desc.in_base + 32'(rng.range(0, int'(desc.in_bytes()) - 1));
        if (desc.out_base == desc.in_base) desc.out16 = 1;
      end
      default: ;
    endcase
    desc.pack(words);
    case (check)
      3: case (rng.range(0, 5))
        0: words[6] |= 32'h1 << (rng.coin() ? rng.range(10, 15) : rng.range(26, 31));
        1: words[7] |= 32'h1 << rng.range(11, 31);
        2: words[8] |= 32'h1 << (rng.coin() ? 3 : rng.range(24, 31));
        3: words[9] |= 32'h1 << rng.range(22, 31);
        4: words[10] |= 32'h1 << rng.range(16, 31);
        default: words[11] |= 32'h1 << rng.range(16, 31);
      endcase
      4: words[8][2:0] = 3'(rng.range(4, 7));
      5: case (rng.range(0, 2))
        0: words[6][9:0] = rng.coin() ? 10'd0 : 10'(rng.range(513, 1023));
        1: words[6][25:16] = rng.coin() ? 10'd0 : 10'(rng.range(513, 1023));
        default: words[7][10:0] = rng.coin() ? 11'd0 : 11'(rng.range(1025, 2047));
      endcase
      default: ;
    endcase
    desc.raw = words;
    desc.has_raw = 1;
    lines.push_back($sformatf("# broken for check %0d", check));
  endfunction

  // the next descriptor of a chain, after prev
  function gw_nlu_tb_desc chain_next(gw_nlu_tb_desc prev, int kind, longint limit,
                                     bit restartable);
    gw_nlu_tb_desc desc;
    bit place;
    int width = prev.width;
    int height = prev.height;
    int channels = prev.channels;
    int first = 0;

    // a 16-bit output is read as bytes, two per element
    if (kind inside {0, 3} && prev.out16) begin
      if (2 * width > 512) kind = 2;
      else width *= 2;
    end
    if (kind == 3) begin
      if (rng.coin() && channels > 1) begin
        first = rng.range(0, channels - 1);
        channels = rng.range(1, channels - first);
      end else if (height > 1) begin
        first = -rng.range(0, height - 1);
        height = rng.range(1, height + first);
      end
    end
    desc = choose(limit, width, height, channels);
    if (desc == null) return null;

    // an in-place reader of a chain that runs again would read what it wrote
    place = chooser.in_place && !restartable;
    case (kind)
      0, 3: begin
        if (place) desc.out16 = 0;
        desc.in_base = prev.out_base;
        if (first > 0) desc.in_base += 32'(first) * prev.out_ch_pitch;
        if (first < 0) desc.in_base += 32'(-first) * prev.out_row_pitch;
        desc.in_row_pitch = prev.out_row_pitch;
        desc.in_ch_pitch = prev.out_ch_pitch;
        if (place) begin
          desc.out_base = desc.in_base;
          desc.out_row_pitch = desc.in_row_pitch;
          desc.out_ch_pitch = desc.in_ch_pitch;
        end else begin
          desc.out_base = allocate(desc.out_bytes());
        end
      end
      1: begin
        desc.out16 = 0;
        desc.in_base = prev.out_base;
        desc.out_base = prev.out_base;
        desc.in_row_pitch = prev.out_row_pitch;
        desc.in_ch_pitch = prev.out_ch_pitch;
        desc.out_row_pitch = prev.out_row_pitch;
        desc.out_ch_pitch = prev.out_ch_pitch;
        if (prev.out16) begin
          desc.width = 2 * prev.width;
          if (desc.width > 512) desc.width = 512;
        end
        if (desc.zy < -128 || desc.zy > 127) desc.zy = 0;
      end
      default: begin
        // output over the previous input, which must hold one byte per element
        desc.width = prev.width;
        desc.height = prev.height;
        desc.channels = prev.channels;
        desc.out16 = 0;
        if (desc.zy < -128 || desc.zy > 127) desc.zy = 0;
        if (!(prev.layout_in() inside {LAYOUT_PLANAR, LAYOUT_ROWS}) ||
            prev.in_bytes() != longint'(prev.width) * prev.height * prev.channels) begin
          desc.out_row_pitch = 32'(desc.width);
          desc.out_ch_pitch = 32'(desc.width * desc.height);
          desc.out_base = allocate(desc.out_bytes());
        end else begin
          desc.out_base = prev.in_base;
          desc.out_row_pitch = prev.in_row_pitch;
          desc.out_ch_pitch = prev.in_ch_pitch;
        end
        desc.in_base = allocate(desc.in_bytes());
        fill_input(desc);
      end
    endcase
    emit(desc);
    return desc;
  endfunction

  function void chain_segment(bit restartable);
    int length = segment.count;
    longint limit = length > 3 ? LongChainWorkLimit : 6000;
    gw_nlu_tb_desc desc;
    chain_descs.delete();
    desc = choose(limit);
    if (desc == null) return;
    desc.in_base = allocate(desc.in_bytes());
    desc.out_base = allocate(desc.out_bytes());
    fill_input(desc);
    emit(desc);
    chain_descs.push_back(desc);

    // a chain that is pushed again after an abort must keep its first input intact
    for (int i = 1; i < length; i++) begin
      int kind = segment.chain;
      if (restartable && kind inside {1, 2}) kind = 0;
      if (length > 3) kind = rng.range(0, 3);
      if (restartable && kind inside {1, 2}) kind = 3;
      desc = chain_next(desc, kind, limit, restartable);
      if (desc == null) return;
      chain_descs.push_back(desc);
    end
  endfunction

  // an error range on one input or output element byte of a descriptor
  function void error_range(gw_nlu_tb_desc desc, int fault);
    int c = rng.range(0, desc.channels - 1);
    int y = rng.range(0, desc.height - 1);
    int x = rng.range(0, desc.width - 1);
    bit [31:0] address;
    bit on_write;
    bit decerr;
    case (rng.range(0, 3))
      0: begin
        c = 0;
        y = 0;
        x = 0;
      end
      1: begin
        c = desc.channels - 1;
        y = desc.height - 1;
        x = desc.width - 1;
      end
      default: ;
    endcase
    on_write = fault >= 2;
    decerr = fault[0];
    address = on_write ? desc.out_address(c, y, x) : desc.in_address(c, y, x);
    lines.push_back($sformatf("error %0h %0h %s %s", address, address,
                              on_write ? "write" : "read", decerr ? "decerr" : "slverr"));
  endfunction

  function void error_segment();
    int target = rng.range(0, segment.count - 1);
    int later = segment.second_fault && target + 1 < segment.count ?
        rng.range(target + 1, segment.count - 1) : -1;
    for (int i = 0; i < segment.count; i++) begin
      gw_nlu_tb_desc desc = independent(0);
      if (desc == null) continue;
      if (i == target) error_range(desc, segment.fault);
      if (i == later) error_range(desc, rng.range(0, 3));
    end
  endfunction

  function void chain_error_segment();
    int target;
    chain_segment(0);
    if (chain_descs.size() == 0) return;
    target = rng.range(0, chain_descs.size() - 1);
    error_range(chain_descs[target], segment.fault);
    if (segment.second_fault && target + 1 < chain_descs.size())
      error_range(chain_descs[rng.range(target + 1, chain_descs.size() - 1)], rng.range(0, 3));
  endfunction

  // the aborted chain pushed again with new tags over the same tensors
  function void resume_segment();
    lines.push_back($sformatf("# segment %0d count %0d delay 0", SEG_RESUME, chain_descs.size()));
    foreach (chain_descs[i]) begin
      chain_descs[i].tag = next_tag++;
      emit(chain_descs[i]);
    end
    if (rng.coin()) void'(independent(0));
  endfunction

  function void draw(int desc_target);
    int latency = rng.range(0, 2);
    lines.push_back($sformatf("seed %0d", seed));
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

    while (desc_count < desc_target) begin
      if (!segment.randomize()) begin
        gw_tb_log::error($sformatf("segment after descriptor %0d of seed %0d not solved",
                                   desc_count, seed));
        break;
      end
      lines.push_back($sformatf("# segment %0d count %0d delay %0d", segment.kind, segment.count,
                                segment.delay));
      case (segment.kind)
        SEG_CLEAN: repeat (segment.count) void'(independent(1));
        SEG_QUEUE_FULL: repeat (segment.count) void'(independent(1, QueueWorkLimit));
        SEG_CHAIN: chain_segment(0);
        SEG_ERROR: error_segment();
        SEG_ABORT: begin
          repeat (segment.count) void'(independent(0));
          if (segment.in_burst)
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
          chain_segment(1);
          if (segment.in_burst)
            lines.push_back($sformatf("abort_in_burst %0d", segment.delay % 1000));
          else lines.push_back($sformatf("abort_at %0d", segment.delay));
          lines.push_back("wait_idle");
          resume_segment();
        end
        default: begin
          chain_segment(0);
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
