  // memory is handed out upwards, so descriptors meet only where a test makes them
  int unsigned next_free = 32'h0001_0000;

  function automatic int unsigned take_range(int unsigned bytes);
    int unsigned base = next_free + pick(0, 63);
    next_free = base + bytes + pick(0, 4096);
    return base;
  endfunction

  function automatic int unsigned span(nlu_desc_t d, bit output_side);
    return output_side ? d.out_last - d.out_base + 1 : d.in_last - d.in_base + 1;
  endfunction

  function automatic nlu_desc_t place(nlu_func_e func, int c, int h, int w, bit out16,
                                      int in_style, int out_style);
    nlu_desc_t d = make_desc(func, c, h, w, out16, 0, 0, in_style, out_style);
    nlu_desc_t placed;
    int unsigned in_base = take_range(span(d, 0));
    int unsigned out_base = take_range(span(d, 1));
    placed = d;
    placed.in_base = in_base;
    placed.out_base = out_base;
    placed.in_last = d.in_last + in_base;
    placed.out_last = d.out_last + out_base;
    return placed;
  endfunction

  function automatic nlu_desc_t random_desc();
    nlu_func_e func = nlu_func_e'(pick(0, 3));
    int c = pick(1, 20);
    int h = pick(1, 20);
    int w = pick(1, 40);
    case (pick(0, 9))
      0: w = pick(40, 200);
      1: c = (func == FUNC_SOFTMAX_S) ? pick(500, 700) : pick(20, 80);
      2: h = pick(40, 120);
      3: begin
        h = 1;
        w = 1;
      end
      default: ;
    endcase
    if (c * h * w > 40000) h = 40000 / (c * w) + 1;
    if (h > 512) h = 512;
    return place(func, c, h, w, chance(40), pick(0, 3), pick(0, 3));
  endfunction

  task automatic wait_records(int want);
    longint start = now;
    while (record_index < want && now - start < timeout) @(posedge clk);
    if (record_index < want) fail($sformatf("%0d of %0d records after %0d cycles", record_index,
                                            want, now - start));
    repeat (20) @(posedge clk);
  endtask

  task automatic test_walk();
    for (int i = 0; i < count; i++) push(random_desc());
    wait_records(pushed.size());
  endtask

  task automatic test_shapes();
    push(place(FUNC_SOFTMAX_C, 1000, 1, 1, 0, 1, 1));
    push(place(FUNC_SOFTMAX_C, 1000, 1, 1, 1, 1, 1));
    push(place(FUNC_SOFTMAX_C, 7, 1, 1, 0, 0, 2));
    push(place(FUNC_SOFTMAX_C, 3, 40, 512, 1, 0, 0));
    push(place(FUNC_SOFTMAX_C, 3, 70, 17, 0, 2, 3));
    push(place(FUNC_SOFTMAX_C, 5, 33, 16, 1, 1, 1));
    push(place(FUNC_SOFTMAX_S, 1024, 2, 3, 1, 1, 0));
    push(place(FUNC_SOFTMAX_S, 2, 300, 300, 0, 0, 0));
    push(place(FUNC_SOFTMAX_S, 600, 3, 5, 1, 3, 2));
    push(place(FUNC_SIGMOID, 3, 200, 300, 1, 0, 0));
    push(place(FUNC_TANH, 30, 20, 20, 0, 1, 1));
    push(place(FUNC_TANH, 30, 20, 20, 0, 1, 0));
    push(place(FUNC_SIGMOID, 9, 512, 1, 1, 2, 2));
    push(place(FUNC_SIGMOID, 1, 1, 512, 1, 3, 3));
    wait_records(pushed.size());
  endtask

  // descriptors that share memory: in place, reading an older output, overwriting an older input
  task automatic test_chain();
    for (int i = 0; i < count; i++) begin
      nlu_desc_t d = random_desc();
      if (pushed.size() > 0 && chance(70)) begin
        desc_c older = pushed[pick(int'(pushed.size()) > 4 ? int'(pushed.size()) - 4 : 0,
                                   int'(pushed.size()) - 1)];
        case (pick(0, 2))
          0: begin
            // exactly in place on the older input
            d = older.d;
            d.func = nlu_func_e'(pick(0, 3));
            d.out16 = 0;
            d.zy = 16'(pick(-128, 127));
            d.out_base = d.in_base;
            d.out_row_pitch = d.in_row_pitch;
            d.out_ch_pitch = d.in_ch_pitch;
            d.out_last = d.in_last;
          end
          1: begin
            // reads the older output as 8-bit input
            if (!older.d.out16) begin
              int unsigned out_base = take_range(span(older.d, 1) * 2);
              d = older.d;
              d.func = nlu_func_e'(pick(0, 3));
              d.in_base = older.d.out_base;
              d.in_row_pitch = older.d.out_row_pitch;
              d.in_ch_pitch = older.d.out_ch_pitch;
              d.in_last = older.d.out_last;
              d.out_base = out_base;
              d.out_last = out_base + (older.d.out_last - older.d.out_base) * (d.out16 ? 2 : 1) + 1;
              d.out_row_pitch = older.d.out_row_pitch * (d.out16 ? 2 : 1);
              d.out_ch_pitch = older.d.out_ch_pitch * (d.out16 ? 2 : 1);
              d.out_last = d.out_base + (int'(d.channels) - 1) * d.out_ch_pitch
                  + (int'(d.height) - 1) * d.out_row_pitch + (d.out16 ? 2 : 1) * int'(d.width) - 1;
            end
          end
          default: begin
            // writes over the older input
            d.out_base = older.d.in_base + pick(0, 64);
            d.out_last = d.out_base + (int'(d.channels) - 1) * d.out_ch_pitch
                + (int'(d.height) - 1) * d.out_row_pitch + (d.out16 ? 2 : 1) * int'(d.width) - 1;
            if (meet(d.in_base, d.in_last, d.out_base, d.out_last)) d = random_desc();
          end
        endcase
      end
      push(d);
    end
    wait_records(pushed.size());
  endtask

  task automatic test_error();
    int target;
    for (int i = 0; i < count; i++) push(random_desc());
    target = pick(1, count - 2);
    for (int i = 0; i < count; i++) expect_cause[i] = (i < target) ? int'(CAUSE_OK)
        : (i == target) ? int'(CAUSE_SLVERR) : int'(CAUSE_CANCELLED);
    err_layer = pushed[target].layer;
    // the failing read is the target's first, whose request number is known once issued
    while (pushed[target].first_rd < 0 && now < timeout) @(posedge clk);
    err_req = rd_req_count - 1;
    wait_records(pushed.size());
  endtask

  task automatic test_abort();
    for (int i = 0; i < count; i++) push(random_desc());
    for (int i = 0; i < count; i++) expect_cause[i] = -1;
    repeat (pick(500, 20000)) @(posedge clk);
    abort_pulse = 1;
    abort_time = now + 1;
    wait_records(pushed.size());
    if (!abort_seen && records_ok != count) fail("abort left no ABORT record");
  endtask

  // an abort during an error drain leaves the failing descriptor its cause
  task automatic test_error_abort();
    int target;
    for (int i = 0; i < count; i++) push(random_desc());
    target = pick(2, count - 2);
    for (int i = 0; i < count; i++) expect_cause[i] = (i < target) ? -2
        : (i == target) ? int'(CAUSE_SLVERR) : int'(CAUSE_CANCELLED);
    while (pushed[target].first_rd < 0 && now < timeout) @(posedge clk);
    err_req = rd_req_count - 1;
    while (!err_sent && now < timeout) @(posedge clk);
    repeat (pick(1, 20)) @(posedge clk);
    abort_pulse = 1;
    wait_records(pushed.size());
  endtask

  // a bad write response fails its descriptor
  task automatic test_write_error();
    int target;
    for (int i = 0; i < count; i++) push(random_desc());
    target = pick(1, count - 2);
    for (int i = 0; i < count; i++) expect_cause[i] = (i < target) ? int'(CAUSE_OK)
        : (i == target) ? int'(CAUSE_SLVERR) : int'(CAUSE_CANCELLED);
    werr_item = pushed[target];
    wait_records(pushed.size());
  endtask

  // one descriptor at a time on the 56x56x64 tensor of the performance figure
  task automatic run_perf(nlu_desc_t set[$]);
    real worst = 0.0;
    foreach (set[i]) begin
      desc_c item;
      longint cycles;
      int beats;
      real ratio;
      push(set[i]);
      item = pushed[$];
      wait_records(pushed.size());
      cycles = now - item.popped_at;
      beats = (item.read_beats > item.write_beats) ? item.read_beats : item.write_beats;
      // the first table fill is outside the figure
      ratio = real'(cycles - 300) / real'(beats);
      $display("perf %s out%0d %s: %0d cycles, %0d read and %0d write beats, %.3f cycles a beat",
               set[i].func.name(), set[i].out16 ? 16 : 8,
               (set[i].in_ch_pitch == 56) ? "interleaved" : "planar", cycles, item.read_beats,
               item.write_beats, ratio);
      if (ratio > worst) worst = ratio;
    end
    if (worst > 1.25) fail($sformatf("%.3f cycles a beat", worst));
  endtask

  task automatic test_perf();
    nlu_desc_t set[$];
    set.push_back(place(FUNC_SIGMOID, 64, 56, 56, 0, 0, 0));
    set.push_back(place(FUNC_SIGMOID, 64, 56, 56, 0, 1, 1));
    set.push_back(place(FUNC_TANH, 64, 56, 56, 1, 0, 0));
    set.push_back(place(FUNC_TANH, 64, 56, 56, 1, 1, 1));
    set.push_back(place(FUNC_SOFTMAX_C, 64, 56, 56, 0, 0, 0));
    set.push_back(place(FUNC_SOFTMAX_C, 64, 56, 56, 0, 1, 1));
    set.push_back(place(FUNC_SOFTMAX_C, 64, 56, 56, 1, 1, 1));
    set.push_back(place(FUNC_SOFTMAX_S, 64, 56, 56, 0, 0, 0));
    set.push_back(place(FUNC_SOFTMAX_S, 64, 56, 56, 0, 1, 1));
    set.push_back(place(FUNC_SOFTMAX_S, 64, 56, 56, 1, 0, 0));
    run_perf(set);
  endtask

  // softmax at 16-bit output where the group also sets the read length
  task automatic test_perf_wide();
    nlu_desc_t set[$];
    set.push_back(place(FUNC_SOFTMAX_C, 64, 56, 56, 1, 0, 0));
    set.push_back(place(FUNC_SOFTMAX_S, 64, 56, 56, 1, 1, 1));
    run_perf(set);
  endtask

  // read idle between back-to-back independent descriptors
  task automatic test_b2b();
    longint gap = 0;
    push(place(FUNC_SIGMOID, 64, 56, 56, 0, 0, 0));
    push(place(FUNC_TANH, 64, 56, 56, 0, 1, 1));
    push(place(FUNC_SOFTMAX_C, 16, 56, 56, 0, 0, 0));
    push(place(FUNC_SOFTMAX_S, 16, 56, 56, 1, 0, 0));
    push(place(FUNC_SIGMOID, 64, 56, 56, 1, 0, 0));
    wait_records(pushed.size());
    for (int i = 1; i < pushed.size(); i++) begin
      longint idle = pushed[i].first_r_beat - pushed[i-1].last_rd_data - 1;
      if (idle > gap) gap = idle;
    end
    $display("perf back to back: longest read idle between descriptors %0d cycles", gap);
    if (gap > 64) fail("read channel idle between independent descriptors");
  endtask

  // long, 1x1x1, long: the third fill goes into its own set while the first still runs
  task automatic test_fill_ahead();
    longint idle;
    push(place(FUNC_SIGMOID, 64, 56, 56, 0, 0, 0));
    push(place(FUNC_SIGMOID, 1, 1, 1, 0, 0, 0));
    push(place(FUNC_SIGMOID, 64, 56, 56, 0, 0, 0));
    wait_records(pushed.size());
    $display("perf fill ahead: third fill at %0d, last retirement of the first at %0d",
             pushed[2].fill_at, pushed[0].last_retire_at);
    if (pushed[2].fill_at < 0 || pushed[2].fill_at >= pushed[0].last_retire_at) begin
      fail("third table fill waited for the first descriptor to retire");
    end
    idle = pushed[2].first_r_beat - pushed[1].last_rd_data - 1;
    $display("perf fill ahead: read idle before the third descriptor %0d cycles", idle);
    if (idle > 64) fail("read channel idle before the third descriptor");
  endtask

  // L S S L L S S L, each with its own scale, so that a command on another layer's set shows
  task automatic test_own_tables();
    for (int i = 0; i < 8; i++) begin
      nlu_desc_t d;
      if (i % 4 == 0 || i % 4 == 3) d = place(FUNC_SIGMOID, 64, 56, 56, 0, 0, 0);
      else d = place(FUNC_SIGMOID, 1, 1, 1, 0, 0, 0);
      d.m = 16'(1000 * (i + 1));
      d.k = 5'(8);
      push(d);
    end
    wait_records(pushed.size());
    foreach (pushed[i]) begin
      if (!pushed[i].filled || pushed[i].cmds == 0) begin
        fail($sformatf("layer %0d ran without its own fill", pushed[i].layer));
      end
    end
  endtask

  initial begin
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("count=%d", count));
    void'($urandom(seed));
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    case (test)
      "walk": test_walk();
      "shapes": test_shapes();
      "chain": test_chain();
      "error": test_error();
      "abort": test_abort();
      "error_abort": test_error_abort();
      "write_error": test_write_error();
      "perf": test_perf();
      "perf_wide": test_perf_wide();
      "b2b": test_b2b();
      "fill_ahead": test_fill_ahead();
      "own_tables": test_own_tables();
      default: fail($sformatf("no test %s", test));
    endcase
    if (!desc.idle) fail("sequencer not idle at the end");
    if (errors == 0) $display("PASS %s seed %0d: %0d records", test, seed, record_index);
    else $display("FAIL %s seed %0d: %0d errors", test, seed, errors);
    $finish;
  end
