module tb_act_buf;
  import gw_pkg::*;

  localparam int LINE_WORDS_MAX = MAP_MAX / WORD_BYTES;
  localparam int STORE_HALF = ACT_WORDS / 2;
  localparam int READER_ROWS = 3;

  typedef struct {
    logic [LANES-1:0][TAPS-1:0][ACT_W-1:0] act;
    logic [LANES-1:0][TAPS-1:0] pad;
    beat_tag_t tag;
  } beat_t;

  typedef struct {
    int base;
    int width;
    int words;
    int channels;
    int rows;
  } tile_t;

  logic clk;
  logic rst_n;

  gw_fill_if fill ();
  gw_seg_if seg ();
  gw_beat_if beat ();

  gw_act_buf u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .fill (fill.sink),
      .seg  (seg.act_buf),
      .beat (beat.source)
  );

  // store contents as written through the fill port
  logic [ACT_W-1:0] mirror[ACT_WORDS][WORD_BYTES];

  beat_t expected[$];
  int errors;
  int beats_seen;
  int segs_sent;
  int dones_seen;
  int rows_seen;
  int fill_gap_pct;
  int seg_gap_pct;
  longint cycle;
  longint first_beat_cycle;
  longint last_beat_cycle;
  int window_beats;
  int debug;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // stimulus helpers

  function automatic int chance(int pct);
    return ($urandom_range(99) < pct) ? 1 : 0;
  endfunction

  // Drivers change inputs on the falling edge. Ready comes from flops only, so its
  // value there is the one the rising edge samples.
  task automatic wait_ready(ref logic ready);
    while (!ready) @(negedge clk);
    @(negedge clk);
  endtask

  task automatic idle_fill();
    fill.valid = 1'b0;
    fill.addr = '0;
    fill.data = '0;
    fill.line_end = 1'b0;
    fill.req_end = 1'b0;
    fill.layer = '0;
    fill.err = 1'b0;
  endtask

  task automatic idle_seg();
    seg.valid = 1'b0;
    seg.seg   = '0;
    seg.flush = 1'b0;
  endtask

  task automatic fill_tile(tile_t tile);
    @(negedge clk);
    for (int line = 0; line < tile.channels * tile.rows; line++) begin
      for (int w = 0; w < tile.words; w++) begin
        logic [WORD_W-1:0] data;
        int addr;
        while (chance(
            fill_gap_pct
        ) != 0) begin
          fill.valid = 1'b0;
          @(negedge clk);
        end
        for (int k = 0; k < WORD_W / 32; k++) begin
          data[k*32+:32] = $urandom;
        end
        addr = (tile.base + line * tile.words + w) % ACT_WORDS;
        fill.valid = 1'b1;
        fill.addr = STORE_AW'(addr);
        fill.data = data;
        fill.line_end = (w == tile.words - 1);
        fill.req_end = (w == tile.words - 1) && (line == tile.channels * tile.rows - 1);
        fill.layer = LAYER_W'($urandom);
        wait_ready(fill.ready);
        for (int b = 0; b < WORD_BYTES; b++) begin
          mirror[addr][b] = data[b*ACT_W+:ACT_W];
        end
      end
    end
    fill.valid = 1'b0;
  endtask

  function automatic tile_t make_tile(int base, int width, int channels, int rows);
    tile_t tile;
    tile.base = base % ACT_WORDS;
    tile.width = width;
    tile.words = (width + WORD_BYTES - 1) / WORD_BYTES;
    tile.channels = channels;
    tile.rows = rows;
    while (tile.channels * tile.rows * tile.words > STORE_HALF) begin
      if (tile.rows > READER_ROWS) tile.rows--;
      else tile.channels--;
    end
    return tile;
  endfunction

  function automatic int line_addr(tile_t tile, int channel, int row);
    return (tile.base + (channel * tile.rows + row) * tile.words) % ACT_WORDS;
  endfunction

  // expectation

  function automatic logic [ACT_W-1:0] line_byte(int line, int column);
    return mirror[(line+column/WORD_BYTES)%ACT_WORDS][column%WORD_BYTES];
  endfunction

  task automatic expect_segment(seg_t s);
    int stride;
    int out_width;
    int in_width;
    out_width = int'(s.out_width);
    in_width = int'(s.in_width);
    stride = s.stride2 ? 2 : 1;
    for (int ox = 0; ox < out_width; ox++) begin
      beat_t b;
      b.act = '0;
      b.pad = '1;
      for (int i = 0; i < LANES; i++) begin
        for (int t = 0; t < TAPS; t++) begin
          int   column;
          int   channel;
          int   row;
          logic used;
          if (s.kernel == KERNEL_1X1) begin
            channel = 9 * i + t;
            row = 0;
            column = stride * ox;
            used = (channel < TERMS) && (channel < int'(s.chan_count));
          end else begin
            channel = i;
            row = t / 3;
            column = stride * ox - int'(s.pad_left) + t % 3;
            used = (channel < int'(s.chan_count)) && (s.kernel == KERNEL_DW3X3 || channel < SLOTS);
          end
          used = used && !s.row_pad[row] && column >= 0 && column < in_width;
          if (used) begin
            b.pad[i][t] = 1'b0;
            b.act[i][t] = line_byte(int'(s.row_addr[row]) + channel * int'(s.chan_stride), column);
          end
        end
      end
      b.tag = s.tag;
      b.tag.pixel = s.tag.pixel + PIX_W'(ox);
      b.tag.out_col = MAP_W'(ox);
      b.tag.chunk_first = s.tag.chunk_first && (ox == 0);
      b.tag.pslot_end = s.tag.pslot_end && (ox == out_width - 1);
      b.tag.slot_end = s.tag.slot_end && (ox == out_width - 1);
      b.tag.row_end = (ox == out_width - 1);
      expected.push_back(b);
    end
  endtask

  // segment generation

  function automatic int mode_channels(kernel_e kernel);
    case (kernel)
      KERNEL_1X1: return TERMS;
      KERNEL_DW3X3: return LANES;
      default: return SLOTS;
    endcase
  endfunction

  function automatic seg_t make_segment(tile_t tile, kernel_e kernel, logic stride2);
    seg_t s;
    int   pad_left;
    int   pad_right;
    int   conv_width;
    int   chunk;
    int   first_channel;
    int   first_row;
    int   stride;

    s = '0;
    s.kernel = kernel;
    s.stride2 = stride2;
    stride = stride2 ? 2 : 1;
    s.in_width = MAP_W'(tile.width);
    s.chan_stride = ACT_AW'(tile.rows * tile.words);
    s.tag = beat_tag_t'({$urandom, $urandom, $urandom});

    if (kernel == KERNEL_1X1) begin
      chunk = (tile.channels < TERMS) ? tile.channels : TERMS;
      pad_left = 0;
      conv_width = (tile.width - 1) / stride + 1;
      s.pad_left = 1'($urandom);
      first_row = $urandom_range(tile.rows - 1);
      s.row_pad = {2'($urandom), 1'(chance(10))};
    end else begin
      chunk = (kernel == KERNEL_DW3X3) ? LANES : SLOTS;
      if (tile.channels < chunk) chunk = tile.channels;
      do begin
        pad_left  = $urandom_range(1);
        pad_right = $urandom_range(1);
      end while (tile.width + pad_left + pad_right < 3);
      conv_width = (tile.width + pad_left + pad_right - 3) / stride + 1;
      s.pad_left = 1'(pad_left);
      first_row  = $urandom_range(tile.rows) - 1;
      if (first_row > tile.rows - 2) first_row = tile.rows - 2;
      for (int r = 0; r < 3; r++) begin
        s.row_pad[r] = (first_row + r < 0) || (first_row + r >= tile.rows) || (chance(5) != 0);
      end
    end

    s.chan_count = CHUNK_CH_W'($urandom_range(chunk, 1));
    if (chance(50) != 0) s.chan_count = CHUNK_CH_W'(chunk);
    first_channel = $urandom_range(tile.channels - int'(s.chan_count));
    // counts past the mode's own channels must leave the extra groups padded
    if (chance(10) != 0 && int'(s.chan_count) == chunk && chunk == mode_channels(kernel)) begin
      s.chan_count = CHUNK_CH_W'($urandom_range((1 << CHUNK_CH_W) - 1, chunk));
    end
    for (int r = 0; r < 3; r++) begin
      if (first_row + r >= 0 && first_row + r < tile.rows) begin
        s.row_addr[r] = ACT_AW'(line_addr(tile, first_channel, first_row + r));
      end else begin
        s.row_addr[r] = ACT_AW'($urandom);
      end
    end
    if (kernel == KERNEL_1X1) begin
      s.row_addr[1] = ACT_AW'($urandom);
      s.row_addr[2] = ACT_AW'($urandom);
    end
    s.out_width = MAP_W'(conv_width);
    if (chance(20) != 0) s.out_width = MAP_W'($urandom_range(conv_width, 1));
    return s;
  endfunction

  task automatic send_segments(seg_t list[$]);
    @(negedge clk);
    foreach (list[n]) begin
      while (chance(
          seg_gap_pct
      ) != 0) begin
        seg.valid = 1'b0;
        @(negedge clk);
      end
      seg.valid = 1'b1;
      seg.seg   = list[n];
      wait_ready(seg.ready);
      expect_segment(list[n]);
      segs_sent++;
      if (debug) begin
        $display("%0d seg %0d kernel %0d s2 %0d W %0d Wo %0d pl %0d cnt %0d rows %h pad %b cs %0d",
                 cycle, segs_sent, list[n].kernel, list[n].stride2, list[n].in_width,
                 list[n].out_width, list[n].pad_left, list[n].chan_count, list[n].row_addr,
                 list[n].row_pad, list[n].chan_stride);
      end
    end
    seg.valid = 1'b0;
  endtask

  task automatic drain(int limit);
    int waited = 0;
    while ((expected.size() != 0 || dones_seen != segs_sent) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (expected.size() != 0 || dones_seen != segs_sent) begin
      $display("ERROR: drain timeout, %0d beats and %0d dones outstanding", expected.size(),
               segs_sent - dones_seen);
      errors++;
    end
    repeat (4) @(posedge clk);
  endtask

  // scoreboard

  always @(posedge clk) begin
    if (rst_n && beat.valid) begin
      beats_seen++;
      if (debug) $display("%0d beat col %0d end %0d", cycle, beat.tag.out_col, beat.tag.row_end);
      if (first_beat_cycle < 0) first_beat_cycle = cycle;
      last_beat_cycle = cycle;
      window_beats++;
      if (expected.size() == 0) begin
        $display("ERROR: unexpected beat, pixel %0d", beat.tag.pixel);
        errors++;
      end else begin
        beat_t b;
        b = expected.pop_front();
        if (beat.tag != b.tag) begin
          if (errors < 20) $display("ERROR: tag %h, expected %h", beat.tag, b.tag);
          errors++;
        end
        for (int i = 0; i < LANES; i++) begin
          for (int t = 0; t < TAPS; t++) begin
            if (beat.pad[i][t] !== b.pad[i][t] || beat.act[i][t] !== b.act[i][t]) begin
              if (errors < 20) begin
                $display("ERROR: col %0d group %0d tap %0d: act %h pad %b, expected %h pad %b",
                         beat.tag.out_col, i, t, beat.act[i][t], beat.pad[i][t], b.act[i][t],
                         b.pad[i][t]);
              end
              errors++;
            end
          end
        end
        if (beat.tag.row_end) rows_seen++;
      end
    end
    if (rst_n && seg.done) begin
      dones_seen++;
      if (dones_seen > rows_seen + (beat.valid && beat.tag.row_end ? 1 : 0)) begin
        $display("ERROR: done before the last beat of its row");
        errors++;
      end
    end
  end

  // test phases

  task automatic random_kernel(output kernel_e kernel);
    case ($urandom_range(
        2
    ))
      0: kernel = KERNEL_3X3;
      1: kernel = KERNEL_1X1;
      default: kernel = KERNEL_DW3X3;
    endcase
  endtask

  // Each job fills its tile while the previous job's segments run, the way a
  // sequencer overlaps fetch and compute in the ring.
  task automatic run_jobs(int widths[$], int jobs, int segs_per_job);
    tile_t current;
    tile_t next;
    int base;
    base = $urandom_range(ACT_WORDS - 1);
    current = make_tile(base, widths[0], $urandom_range(48, 1), $urandom_range(8, 1));
    fill_tile(current);
    for (int job = 0; job < jobs; job++) begin
      seg_t list  [$];
      int   width;
      width = widths[(job+1)%widths.size()];
      next = make_tile(
          current.base + current.channels * current.rows * current.words,
          width,
          $urandom_range(
              48, 1
          ),
          $urandom_range(
              8, 1)
      );
      list = {};
      for (int n = 0; n < segs_per_job; n++) begin
        kernel_e kernel;
        random_kernel(kernel);
        list.push_back(make_segment(current, kernel, 1'($urandom)));
      end
      fork
        fill_tile(next);
        send_segments(list);
      join
      current = next;
    end
  endtask

  task automatic directed_widths();
    int widths[$] = '{1, 2, 31, 32, 33, 56, 512};
    kernel_e kernels[3] = '{KERNEL_3X3, KERNEL_DW3X3, KERNEL_1X1};
    tile_t tile;
    int base;
    base = 0;
    foreach (widths[w]) begin
      tile = make_tile(base, widths[w], 40, 6);
      fill_tile(tile);
      foreach (kernels[k]) begin
        for (int stride2 = 0; stride2 < 2; stride2++) begin
          seg_t list[$];
          list = {};
          for (int n = 0; n < 6; n++) begin
            list.push_back(make_segment(tile, kernels[k], 1'(stride2)));
          end
          send_segments(list);
        end
      end
      drain(200000);
      base = (tile.base + tile.channels * tile.rows * tile.words) % ACT_WORDS;
    end
  endtask

  task automatic flush_test();
    tile_t tile;
    tile_t next;
    seg_t  list [$];
    tile = make_tile($urandom_range(ACT_WORDS - 1), 224, 40, 6);
    fill_tile(tile);
    next = make_tile(tile.base + tile.channels * tile.rows * tile.words, 90, 40, 8);
    // the next tile fills across every flush
    fork
      fill_tile(next);
      for (int round = 0; round < 8; round++) begin
        list = {};
        for (int n = 0; n < 4; n++) begin
          kernel_e kernel;
          random_kernel(kernel);
          list.push_back(make_segment(tile, kernel, 1'($urandom)));
        end
        send_segments(list);
        repeat ($urandom_range(300, 1)) @(posedge clk);
        @(negedge clk);
        seg.flush = 1'b1;
        @(negedge clk);
        seg.flush  = 1'b0;
        expected   = {};
        dones_seen = segs_sent;
        rows_seen  = segs_sent;
        repeat (20) @(posedge clk);
        if (beat.valid) begin
          $display("ERROR: beat after flush");
          errors++;
        end
      end
    join
    list = {};
    for (int n = 0; n < 12; n++) begin
      kernel_e kernel;
      random_kernel(kernel);
      list.push_back(make_segment(next, kernel, 1'($urandom)));
    end
    send_segments(list);
    drain(100000);
  endtask

  task automatic reset_test();
    tile_t tile;
    seg_t  list [$];
    tile = make_tile($urandom_range(ACT_WORDS - 1), 100, 40, 6);
    fill_tile(tile);
    list = {};
    for (int n = 0; n < 6; n++) list.push_back(make_segment(tile, KERNEL_DW3X3, 1'b0));
    fork
      send_segments(list);
    join_none
    repeat (150) @(posedge clk);
    disable fork;
    @(negedge clk);
    idle_seg();
    idle_fill();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    expected = {};
    dones_seen = segs_sent;
    rows_seen = segs_sent;
    // segment in the first cycle after reset
    list = {};
    for (int n = 0; n < 6; n++) list.push_back(make_segment(tile, KERNEL_3X3, 1'($urandom)));
    send_segments(list);
    drain(100000);
  endtask

  // back-to-back rows over a whole tile, no fill traffic
  task automatic measure(int width, kernel_e kernel, logic stride2, logic with_fill,
                         output real rate, output real bubbles);
    tile_t tile;
    tile_t other;
    seg_t list[$];
    int rows;
    int beats;
    tile = make_tile($urandom_range(ACT_WORDS - 1), width, 36, 32);
    fill_tile(tile);
    list = {};
    rows = 24;
    for (int n = 0; n < rows; n++) begin
      seg_t s;
      int   y;
      s = make_segment(tile, kernel, stride2);
      y = n % (tile.rows - 2);
      s.chan_count = CHUNK_CH_W'(mode_channels(kernel));
      s.row_pad = '0;
      s.pad_left = (kernel != KERNEL_1X1);
      s.out_width = MAP_W'((width - 1) / (stride2 ? 2 : 1) + 1);
      for (int r = 0; r < 3; r++) s.row_addr[r] = ACT_AW'(line_addr(tile, 0, y + r));
      list.push_back(s);
    end
    other = make_tile(tile.base + tile.channels * tile.rows * tile.words, width, 36, 32);
    seg_gap_pct = 0;
    window_beats = 0;
    first_beat_cycle = -1;
    if (with_fill) begin
      fork
        send_segments(list);
        fill_tile(other);
      join
    end else begin
      send_segments(list);
    end
    drain(100000);
    beats = window_beats;
    if (debug)
      $display("measure: %0d beats from %0d to %0d", beats, first_beat_cycle, last_beat_cycle);
    rate = real'(beats) / real'(last_beat_cycle - first_beat_cycle + 1);
    bubbles = real'(last_beat_cycle - first_beat_cycle + 1 - beats) / real'(rows);
  endtask

  task automatic throughput();
    int widths[$] = '{56, 224};
    kernel_e kernels[3] = '{KERNEL_3X3, KERNEL_DW3X3, KERNEL_1X1};
    string names[3] = '{"3x3", "depthwise", "1x1"};
    real rate;
    real bubbles;
    real fill_rate;
    real fill_bubbles;
    int more_widths;
    if (!$value$plusargs("more_widths=%d", more_widths)) more_widths = 0;
    if (more_widths != 0) widths = '{7, 14, 28, 32, 56, 64, 112, 224, 256, 512};
    fill_gap_pct = 0;
    $display("throughput over 24 back-to-back rows, idle fill and fill at one word per cycle");
    foreach (widths[w]) begin
      foreach (kernels[k]) begin
        for (int stride2 = 0; stride2 < 2; stride2++) begin
          measure(widths[w], kernels[k], 1'(stride2), 1'b0, rate, bubbles);
          measure(widths[w], kernels[k], 1'(stride2), 1'b1, fill_rate, fill_bubbles);
          $display("  W %3d %-9s stride %0d: %5.3f beats/cycle %5.2f bubbles/row | %5.3f %5.2f",
                   widths[w], names[k], stride2 + 1, rate, bubbles, fill_rate, fill_bubbles);
          if (widths[w] == 224 && rate < 0.99) begin
            $display("ERROR: long rows below one beat per cycle");
            errors++;
          end
          if (widths[w] == 56 && bubbles > 4.0) begin
            $display("ERROR: more than four bubbles per short row");
            errors++;
          end
        end
      end
    end
  endtask

  initial begin
    int seed;
    int random_jobs;
    int only_throughput;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("jobs=%d", random_jobs)) random_jobs = 40;
    void'($urandom(seed));
    if (!$value$plusargs("debug=%d", debug)) debug = 0;
    errors = 0;
    cycle = 0;
    first_beat_cycle = -1;
    foreach (mirror[a, b]) mirror[a][b] = '0;
    idle_fill();
    idle_seg();
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    fill_gap_pct = 30;
    seg_gap_pct = 20;
    if (!$value$plusargs("only_throughput=%d", only_throughput)) only_throughput = 0;
    if (only_throughput != 0) begin
      throughput();
      $finish;
    end
    directed_widths();
    $display("directed widths done, %0d beats, %0d errors", beats_seen, errors);

    fill_gap_pct = 20;
    seg_gap_pct  = 10;
    run_jobs('{1, 2, 31, 32, 33, 56, 512, 100, 224, 7, 64, 250}, random_jobs, 8);
    drain(400000);
    $display("random jobs done, %0d beats, %0d errors", beats_seen, errors);

    flush_test();
    reset_test();
    $display("flush and reset done, %0d beats, %0d errors", beats_seen, errors);

    throughput();

    if (errors == 0 && dones_seen == segs_sent) begin
      $display("PASS: %0d segments, %0d beats", segs_sent, beats_seen);
    end else begin
      $display("FAIL: %0d errors", errors);
      $fatal(1, "act_buf unit test failed");
    end
    $finish;
  end

  // stall watchdog: beats owed but none arriving
  initial begin
    int idle;
    idle = 0;
    forever begin
      @(posedge clk);
      idle = (expected.size() == 0 || beat.valid) ? 0 : idle + 1;
      if (idle > 20000) $fatal(1, "no beat for 20000 cycles with %0d owed", expected.size());
    end
  end

endmodule
