class gw_nlu_tb_directed;
  localparam bit [11:0] RegRecCycles = 12'h088;
  localparam bit [11:0] RegRecPop = 12'h08c;

  gw_nlu_tb_env env;
  gw_tb_directed engine;
  gw_tb_rng rng;
  gw_nlu_tb_desc descs[$];
  int pushed;

  function new(gw_nlu_tb_env environment);
    env = environment;
    rng = env.rng;
    engine = new(env);
  endfunction

  task run(string name);
    case (name)
      "nlu_regs": registers();
      "nlu_push_checks": push_checks();
      "nlu_reset_mid": reset_mid_traffic();
      "nlu_abort_write": abort_during_write();
      "nlu_abort_error": abort_in_error_drain();
      "nlu_irq": interrupts();
      "nlu_perf": performance();
      default: gw_tb_log::error($sformatf("unknown test %s", name));
    endcase
  endtask

  function bit [31:0] allocate(longint size);
    bit [31:0] base = env.next_free + 32'(rng.range(48, 300));
    env.next_free = base + 32'(size);
    return base;
  endfunction

  // a descriptor whose outputs the testbench computes itself
  function gw_nlu_tb_desc make_desc(int func, bit out16, int width, int height, int channels,
                                    int layout = -1);
    gw_nlu_tb_desc desc = new();
    desc.func = func;
    desc.out16 = out16;
    desc.width = width;
    desc.height = height;
    desc.channels = channels;
    desc.scale_m = rng.range(32, 65535);
    desc.scale_k = 0;
    desc.q = rng.percent(30) ? (rng.coin() ? 0 : 15) : rng.range(0, 15);
    desc.zx = rng.range(-128, 127);
    desc.zy = out16 ? rng.range(-32768, 32767) : rng.range(-128, 127);
    desc.tag = 16'(rng.next());
    if (layout < 0) layout = rng.range(LAYOUT_PLANAR, LAYOUT_ROWS);
    if (layout == LAYOUT_PLANAR) begin
      desc.in_row_pitch = 32'(width);
      desc.in_ch_pitch = 32'(width * height);
      desc.out_row_pitch = 32'(desc.element_bytes() * width);
      desc.out_ch_pitch = 32'(desc.element_bytes() * width * height);
    end else begin
      desc.in_ch_pitch = 32'(width);
      desc.in_row_pitch = 32'(width * channels);
      desc.out_ch_pitch = 32'(desc.element_bytes() * width);
      desc.out_row_pitch = 32'(desc.element_bytes() * width * channels);
    end
    desc.in_base = allocate(desc.in_bytes());
    desc.out_base = allocate(desc.out_bytes());
    for (int c = 0; c < channels; c++)
      for (int y = 0; y < height; y++)
        for (int x = 0; x < width; x++)
          env.memory.write_byte(desc.in_address(c, y, x),
                                rng.percent(10) ? 8'(desc.zx) : 8'(rng.next()));
    descs.push_back(desc);
    return desc;
  endfunction

  function gw_nlu_tb_desc small_desc();
    return make_desc(rng.range(FUNC_SIGMOID, FUNC_SOFTMAX_S), rng.coin(), rng.range(1, 40),
                     rng.range(1, 12), rng.range(1, 20));
  endfunction

  function void expect_ok(gw_nlu_tb_desc desc);
    gw_tb_record_t record;
    record.tag = desc.tag;
    record.cause = gw_tb_env::CauseOk;
    record.saturated = gw_nlu_tb_expect_steep(desc, env.memory, env.board);
    env.board.records.push_back(record);
  endfunction

  function longint steep_count(gw_nlu_tb_desc desc);
    gw_tb_scoreboard scratch = new();
    return gw_nlu_tb_expect_steep(desc, env.memory, scratch);
  endfunction

  function void expect_record(bit [15:0] tag, int cause, longint saturated);
    gw_tb_record_t record;
    record.tag = tag;
    record.cause = cause;
    record.saturated = saturated;
    env.board.records.push_back(record);
  endfunction

  function void allow_output(gw_nlu_tb_desc desc);
    env.board.allow(desc.out_base, 32'(desc.out_last()));
  endfunction

  task push(gw_nlu_tb_desc desc);
    bit [31:0] words[12];
    desc.pack(words);
    gw_tb_log::info(desc.describe());
    if (env.perf.descs.size() <= pushed) env.perf.add(desc);
    env.push_desc(pushed++, words, 0);
  endtask

  // memory holds the descriptor's expected output, for a record that shows it completed
  function void check_output(gw_nlu_tb_desc desc);
    gw_tb_scoreboard expected = new();
    bit [31:0] address;
    int wrong;
    void'(gw_nlu_tb_expect_steep(desc, env.memory, expected));
    if (expected.expected.first(address)) begin
      do if (env.memory.read_byte(address) != expected.expected[address]) wrong++;
      while (expected.expected.next(address));
    end
    if (wrong > 0)
      gw_tb_log::error($sformatf("descriptor %04h completed with %0d wrong output bytes",
                                 desc.tag, wrong));
  endfunction

  function bit listed(bit [11:0] address);
    return address <= 12'h024 || (address >= 12'h040 && address <= 12'h070) ||
        (address >= 12'h080 && address <= 12'h08c);
  endfunction

  task check_reset_values();
    bit [31:0] value;
    env.expect_read(env.RegId, env.id_value, "ID");
    env.expect_read(env.RegCtrl, 0, "CTRL");
    env.expect_read(env.RegStatus, 0, "STATUS after reset");
    env.expect_read(env.RegIrqStatus, 0, "IRQ_STATUS after reset");
    env.expect_read(env.RegIrqEnable, 0, "IRQ_ENABLE after reset");
    env.expect_read(env.RegErrStatus, 0, "ERR_STATUS after reset");
    env.expect_read(env.RegErrLayer, 0, "ERR_DESC after reset");
    env.expect_read(env.RegErrAddr, 0, "ERR_ADDR after reset");
    env.expect_read(env.RegErrCheck, 0, "ERR_CHECK after reset");
    env.read(env.RegCycle, value);
    if (value > 400) gw_tb_log::error($sformatf("CYCLE reads %0d soon after reset", value));
    for (int i = 0; i < 12; i++)
      env.expect_read(env.RegStaging + 12'(4 * i), 0, $sformatf("staging word %0d after reset", i));
    env.expect_read(env.RegPush, 0, "PUSH after reset");
    for (bit [11:0] a = env.RegRecInfo; a <= RegRecPop; a += 4)
      env.expect_read(a, 0, "record register after reset");
  endtask

  task registers();
    bit [31:0] value;
    bit [31:0] written;
    bit [31:0] first;
    longint first_cycle;
    env.reset(rng.range(2, 12));
    check_reset_values();

    // unlisted addresses read zero and ignore writes
    for (int a = 0; a < 4096; a += 4)
      if (!listed(12'(a))) env.expect_read(12'(a), 0, "unlisted address");
    for (int a = 0; a < 4096; a += 4)
      if (!listed(12'(a))) env.write(12'(a), 32'hffff_ffff, 4'(rng.next()));
    for (int a = 0; a < 4096; a += 4)
      if (!listed(12'(a)) && rng.percent(10)) env.expect_read(12'(a), 0, "unlisted address");
    env.expect_read(env.RegIrqEnable, 0, "IRQ_ENABLE after unlisted writes");
    env.expect_read(env.RegStatus, 0, "STATUS after unlisted writes");
    for (int i = 0; i < 12; i++)
      env.expect_read(env.RegStaging + 12'(4 * i), 0, "staging after unlisted writes");

    // staging registers hold every bit and honour the strobes
    for (int i = 0; i < 12; i++) begin
      bit [11:0] address = env.RegStaging + 12'(4 * i);
      bit [31:0] update = rng.next();
      bit [3:0] strobe = 4'(rng.next());
      written = rng.next();
      env.write(address, written);
      env.expect_read(address, written, $sformatf("staging word %0d", i));
      env.write(address, update, strobe);
      for (int b = 0; b < 4; b++) if (strobe[b]) written[b*8+:8] = update[b*8+:8];
      env.expect_read(address, written, $sformatf("staging word %0d after strobed write", i));
      env.write(address, 0);
    end

    // interrupt enable
    env.write(env.RegIrqEnable, 32'hffff_ffff);
    env.expect_read(env.RegIrqEnable, 32'h3, "IRQ_ENABLE after writing ones");
    env.write(env.RegIrqEnable, 32'h0, 4'h0);
    env.expect_read(env.RegIrqEnable, 32'h3, "IRQ_ENABLE after a write without strobes");
    env.write(env.RegIrqEnable, 32'h0, 4'he);
    env.expect_read(env.RegIrqEnable, 32'h3, "IRQ_ENABLE after a write without byte 0");
    env.write(env.RegIrqEnable, 32'h0);
    env.expect_read(env.RegIrqEnable, 32'h0, "IRQ_ENABLE cleared");

    // read-only, write-only and clear-on-write registers at rest
    env.write(env.RegId, rng.next());
    env.expect_read(env.RegId, env.id_value, "ID after a write");
    env.write(env.RegStatus, 32'hffff_ffff);
    env.write(env.RegErrLayer, 32'hffff_ffff);
    env.write(env.RegErrAddr, 32'hffff_ffff);
    env.write(env.RegErrCheck, 32'hffff_ffff);
    env.write(env.RegIrqStatus, 32'hffff_ffff);
    env.write(env.RegErrStatus, 32'hffff_ffff);
    for (bit [11:0] a = env.RegRecInfo; a < RegRecPop; a += 4) env.write(a, rng.next());
    env.write(RegRecPop, rng.next());
    env.write(env.RegCtrl, 32'hffff_fffe);
    env.expect_read(env.RegCtrl, 0, "CTRL after a write");
    env.expect_read(env.RegStatus, 0, "STATUS after writes to read-only registers");
    for (bit [11:0] a = env.RegIrqStatus; a <= env.RegErrCheck; a += 4)
      if (a != env.RegIrqEnable) env.expect_read(a, 0, "status register after writes");
    for (bit [11:0] a = env.RegRecInfo; a <= RegRecPop; a += 4)
      env.expect_read(a, 0, "record register after writes");

    // clear-on-write acts on the whole word, whatever the strobes
    w1c_without_strobes();

    // cycle counter
    env.read(env.RegCycle, first);
    first_cycle = env.cycle;
    env.wait_cycles(rng.range(0, 50));
    env.write(env.RegCycle, rng.next());
    env.read(env.RegCycle, value);
    if (value - first != 32'(env.cycle - first_cycle))
      gw_tb_log::error($sformatf("CYCLE advanced by %0d over %0d cycles", value - first,
                                 env.cycle - first_cycle));

    // a write in the first cycle after a second reset
    env.reset(rng.range(1, 6), 1);
    check_reset_values();
  endtask

  // a malformed push sets MALFORMED and ERROR, which writes without strobes clear
  task w1c_without_strobes();
    gw_nlu_tb_desc desc = small_desc();
    bit [31:0] words[12];
    bit refused;
    int code;
    desc.pack(words);
    words[8][2:0] = 3'd5;
    env.push_words(words, refused, code);
    if (!refused || code != 4)
      gw_tb_log::error($sformatf("push of function 5 refused %0d with check %0d", refused, code));
    env.expect_read(env.RegErrStatus, 32'h1, "ERR_STATUS after a malformed push");
    env.expect_read(env.RegIrqStatus, 32'h2, "IRQ_STATUS after a malformed push");
    env.expect_read(env.RegErrCheck, 32'd4, "ERR_CHECK after a malformed push");
    env.write(env.RegErrStatus, 32'h1, 4'h0);
    env.expect_read(env.RegErrStatus, 0, "ERR_STATUS after a clear without strobes");
    env.write(env.RegIrqStatus, 32'h2, 4'h0);
    env.expect_read(env.RegIrqStatus, 0, "IRQ_STATUS after a clear without strobes");
    env.expect_read(env.RegErrCheck, 32'd4, "ERR_CHECK keeps the last refusal");
    descs.delete();
  endtask

  // every push check on a legal descriptor, in the specification's order
  task push_checks();
    gw_nlu_tb_desc desc;
    gw_nlu_tb_desc queued[$];
    bit [31:0] legal[12];
    bit [31:0] words[12];
    bit [31:0] value;
    bit refused;
    int code;
    env.reset(rng.range(2, 12));
    env.write(env.RegIrqEnable, 32'h3);
    desc = make_desc(FUNC_SIGMOID, 0, 8, 4, 4);
    desc.pack(legal);

    for (int check = 3; check <= 9; check++) begin
      words = legal;
      case (check)
        3: words[6 + rng.range(0, 5)][31] = 1'b1;
        4: words[8][2:0] = 3'(rng.range(4, 7));
        5: words[6][9:0] = rng.coin() ? 10'd0 : 10'd513;
        6: words[9][15:0] = 16'd0;
        7: words[10] = 32'h0000_0080;
        8: words[1] = 32'hffff_fff0;
        default: words[1] = words[0] + 32'd5;
      endcase
      expect_refusal(words, check, 1);
      env.write(env.RegErrStatus, 32'h1);
      env.write(env.RegIrqStatus, 32'h2);
    end

    // check 1 while ERR_STATUS is set, ahead of a malformed descriptor, without MALFORMED
    words = legal;
    words[8][2:0] = 3'd7;
    expect_refusal(words, 4, 1);
    expect_refusal(legal, 1, 0);
    words[6][9:0] = 10'd0;
    expect_refusal(words, 1, 0);
    env.expect_read(env.RegErrStatus, 32'h1, "ERR_STATUS after check 1");
    env.write(env.RegErrStatus, 32'h1);
    env.write(env.RegIrqStatus, 32'h3);

    // check 2 with eight slots taken, also ahead of a malformed descriptor
    for (int i = 0; i < 8; i++) begin
      gw_nlu_tb_desc next = small_desc();
      expect_ok(next);
      push(next);
      queued.push_back(next);
    end
    env.wait_cycles(rng.range(0, 3000));
    env.read(env.RegStatus, value);
    if (!value[2]) gw_tb_log::error($sformatf("STATUS %08h without FULL with eight slots taken", value));
    expect_refusal(legal, 2, 0);
    words = legal;
    words[9][21:16] = 6'd40;
    expect_refusal(words, 2, 0);
    env.expect_read(env.RegErrStatus, 0, "ERR_STATUS after check 2");
    env.conclude();
  endtask

  task expect_refusal(input bit [31:0] words[12], input int check, input bit malformed);
    bit refused;
    int code;
    bit [31:0] value;
    env.push_words(words, refused, code);
    if (!refused) begin
      gw_tb_log::error($sformatf("push accepted, expected refusal with check %0d", check));
      return;
    end
    if (code != check)
      gw_tb_log::error($sformatf("push refused with check %0d, expected %0d", code, check));
    if (malformed) begin
      env.expect_read(env.RegErrStatus, 32'h1, $sformatf("ERR_STATUS after check %0d", check));
      env.read(env.RegIrqStatus, value);
      if (!value[1]) gw_tb_log::error($sformatf("IRQ_STATUS.ERROR clear after check %0d", check));
    end
  endtask

  // reset during reads, inside a write burst or at a random time, with a push held through it
  task reset_mid_traffic();
    gw_nlu_tb_desc first;
    gw_nlu_tb_desc second;
    gw_nlu_tb_desc third;
    gw_nlu_tb_desc after;
    bit [31:0] words[12];
    int mode = rng.range(0, 2);
    longint start;
    env.reset(rng.range(2, 12));
    env.write(env.RegIrqEnable, 32'h3);
    first = small_desc();
    second = small_desc();
    third = small_desc();
    allow_output(first);
    allow_output(second);
    allow_output(third);
    push(first);
    push(second);
    third.pack(words);
    env.stage(words);
    start = env.cycle;
    case (mode)
      0: while (env.monitor.r_beats == 0 && env.cycle - start < 100000) env.wait_cycles(1);
      1: engine.wait_write_burst();
      default: ;
    endcase
    env.wait_cycles(rng.range(0, mode == 1 ? 2 : 400));
    gw_tb_log::info($sformatf("reset in mode %0d after %0d R and %0d W beats", mode,
                              env.monitor.r_beats, env.monitor.w_beats));
    env.board.records.delete();
    engine.reset_during_push(rng.range(2, 8), rng.coin());
    check_reset_values();
    env.write(env.RegIrqEnable, 32'h3);
    after = small_desc();
    expect_ok(after);
    push(after);
    env.conclude();
  endtask

  // abort inside a write burst of the first of two descriptors
  task abort_during_write();
    gw_nlu_tb_desc first;
    gw_nlu_tb_desc second;
    gw_nlu_tb_desc third;
    bit [31:0] value;
    longint abort_cycle;
    env.reset(rng.range(2, 12));
    env.write(env.RegIrqEnable, 32'h3);
    first = make_desc(rng.range(FUNC_SIGMOID, FUNC_SOFTMAX_S), 1, rng.range(30, 64),
                      rng.range(4, 12), rng.range(4, 16));
    second = make_desc(rng.range(FUNC_SIGMOID, FUNC_SOFTMAX_S), rng.coin(), rng.range(20, 64),
                       rng.range(4, 12), rng.range(4, 16));
    allow_output(first);
    allow_output(second);
    env.perf.add(first);
    env.perf.add(second);
    push(first);
    push(second);

    // odd seeds abort as the second starts reading, so that both can be running
    if (env.plan.seed[0]) wait_read_of(second);
    else engine.wait_write_burst();
    env.sample_abort();
    env.write(env.RegCtrl, 32'h1);
    abort_cycle = env.cycle;
    env.abort_cycle = abort_cycle;
    gw_tb_log::info($sformatf("abort after %0d W beats", env.monitor.w_beats));
    do env.read(env.RegStatus, value); while (value[1:0] != 0 && env.cycle - abort_cycle < 100000);
    if (value[1:0] != 0) begin
      gw_tb_log::error($sformatf(
                       "STATUS %08h long after the abort, %0d reads and %0d writes outstanding",
                       value, env.monitor.reads_outstanding, env.monitor.writes_outstanding));
      env.finish();
    end
    if (env.monitor.last_new_ar > abort_cycle + gw_tb_env::AbortCycles ||
        env.monitor.last_new_aw > abort_cycle + gw_tb_env::AbortCycles)
      gw_tb_log::error($sformatf("new burst at cycle %0d after the abort at %0d",
                                 env.monitor.last_new_ar > env.monitor.last_new_aw ?
                                 env.monitor.last_new_ar : env.monitor.last_new_aw, abort_cycle));
    if (!env.monitor.quiet()) gw_tb_log::error("AXI transactions outstanding after draining");

    // OK, ABORTED and CANCELLED records in that order, and the outputs of OK ones
    expect_record(first.tag, CauseAbortGroup, steep_count(first));
    expect_record(second.tag, CauseAbortGroup, steep_count(second));
    env.collect(1);
    if (env.record_of_desc[0].cause == gw_tb_env::CauseOk) check_output(first);
    if (env.record_of_desc[1].cause == gw_tb_env::CauseOk) check_output(second);
    env.read(env.RegErrStatus, value);
    env.check_abort_status(value, 0, env.record_of_desc[1].cause != gw_tb_env::CauseOk,
                           "after the abort");

    // ERR_DESC logs the first ABORTED record, and stays zero when none was aborted
    if (env.record_of_desc[0].cause == gw_tb_env::CauseAbort)
      env.expect_read(env.RegErrLayer, {12'd0, 4'(gw_tb_env::CauseAbort), first.tag}, "ERR_DESC");
    else if (env.record_of_desc[1].cause == gw_tb_env::CauseAbort)
      env.expect_read(env.RegErrLayer, {12'd0, 4'(gw_tb_env::CauseAbort), second.tag}, "ERR_DESC");
    else env.expect_read(env.RegErrLayer, 0, "ERR_DESC without an ABORTED record");
    env.expect_read(env.RegErrAddr, 0, "ERR_ADDR after the abort");
    env.expect_read(env.RegStatus, 0, "STATUS after the records of the abort");
    env.wait_idle();

    third = small_desc();
    expect_ok(third);
    push(third);
    env.conclude();
  endtask

  // An abort written while an error drain waits for a long descriptor ahead of the failing one.
  // The records ahead can be ABORTED, and ERR_DESC must name the failing descriptor once
  // STATUS.DRAINING has fallen.
  task abort_in_error_drain();
    gw_nlu_tb_desc ahead;
    gw_nlu_tb_desc failing;
    gw_nlu_tb_desc later;
    gw_nlu_tb_desc after;
    gw_tb_error_range_t range;
    bit [31:0] value;
    bit [31:0] logged;
    bit [31:0] status;
    bit [31:0] address;
    int cause = env.plan.seed[0] ? gw_tb_env::CauseDecerr : gw_tb_env::CauseSlverr;
    int early;
    longint start;
    env.plan.rd_latency_min = 20;
    env.plan.rd_latency_max = 120;
    env.plan.wr_latency_min = 100;
    env.plan.wr_latency_max = 300;
    env.configure_from_plusargs();
    env.reset(rng.range(2, 12));
    env.write(env.RegIrqEnable, 32'h3);

    // a write-bound descriptor ahead, so that its writes hold the drain open
    ahead = make_desc(rng.range(FUNC_SIGMOID, FUNC_TANH), 1, rng.range(48, 64), rng.range(12, 16),
                      rng.range(12, 16));
    failing = make_desc(rng.range(FUNC_SIGMOID, FUNC_SOFTMAX_S), rng.coin(), rng.range(8, 40),
                        rng.range(2, 8), rng.range(2, 8));
    later = small_desc();
    range.low = failing.in_address(0, 0, 0);
    range.high = range.low;
    range.on_read = 1;
    range.on_write = 0;
    range.resp = cause == gw_tb_env::CauseDecerr ? 2'b11 : 2'b10;
    env.plan.error_ranges.push_back(range);
    allow_output(ahead);
    allow_output(failing);
    allow_output(later);
    env.perf.add(ahead);
    env.perf.add(failing);
    env.perf.add(later);
    expect_record(ahead.tag, CauseAbortGroup, steep_count(ahead));
    expect_record(failing.tag, cause, -1);
    expect_record(later.tag, gw_tb_env::CauseCancelled, 0);
    push(ahead);
    push(failing);
    push(later);

    // the error response, then the drain
    start = env.cycle;
    while (!(env.axi_vif.rvalid && env.axi_vif.rready && env.axi_vif.rresp[1]) &&
           env.cycle - start < 400000)
      env.wait_cycles(1);
    env.wait_cycles(rng.range(0, 40));
    env.read(env.RegStatus, value);
    if (!value[1]) begin
      gw_tb_log::error($sformatf("STATUS %08h without DRAINING after the error response", value));
      env.finish();
    end

    env.sample_abort();
    env.write(env.RegCtrl, 32'h1, 4'(rng.next()));
    env.abort_cycle = env.cycle;
    gw_tb_log::info($sformatf("abort in the error drain after %0d W beats of %04h",
                              env.perf.w_beats[0], ahead.tag));

    // ERR_DESC may name an ABORTED descriptor while the drain runs, but not after it
    start = env.cycle;
    do begin
      env.read(env.RegStatus, value);
      env.read(env.RegErrLayer, logged);
      if (value[1] && logged[15:0] == ahead.tag) early++;
    end while (value[1] && env.cycle - start < 400000);
    if (value[1]) begin
      gw_tb_log::error($sformatf("STATUS %08h long after the abort", value));
      env.finish();
    end
    env.read(env.RegErrLayer, logged);
    env.read(env.RegErrStatus, status);
    env.read(env.RegErrAddr, address);
    gw_tb_log::info($sformatf("ERR_DESC named %04h in %0d polls during the drain", ahead.tag,
                              early));
    if (logged != {12'd0, 4'(cause), failing.tag})
      gw_tb_log::error($sformatf("ERR_DESC %08h after DRAINING fell, expected tag %04h cause %0d",
                                 logged, failing.tag, cause));
    if (status != ((32'h1 << cause) | 32'h20))
      gw_tb_log::error($sformatf("ERR_STATUS %02h after an abort in an error drain, expected %02h",
                                 status, (32'h1 << cause) | 32'h20));
    if (!env.failing_burst(1, cause, address))
      gw_tb_log::error($sformatf("ERR_ADDR %08h is no burst of %04h whose response is cause %0d",
                                 address, failing.tag, cause));

    // OK or ABORTED ahead, the error cause, then CANCELLED
    env.collect(1);
    if (env.record_of_desc[0].cause == gw_tb_env::CauseOk) check_output(ahead);
    env.expect_read(env.RegErrLayer, {12'd0, 4'(cause), failing.tag}, "ERR_DESC after the records");
    env.wait_idle();

    after = small_desc();
    expect_ok(after);
    push(after);
    env.conclude();
  endtask

  task wait_read_of(gw_nlu_tb_desc desc);
    longint start = env.cycle;
    longint low = longint'(desc.in_base) & ~64'hf;
    while (env.cycle - start < 400000) begin
      env.wait_cycles(1);
      if (env.axi_vif.arvalid && env.axi_vif.arready && longint'(env.axi_vif.araddr) >= low &&
          longint'(env.axi_vif.araddr) <= desc.in_last())
        return;
    end
  endtask

  // done and error interrupts against their status bits and enables
  task interrupts();
    gw_nlu_tb_desc desc;
    gw_tb_error_range_t range;
    bit [31:0] words[12];
    bit [31:0] value;
    bit refused;
    int code;
    env.reset(rng.range(2, 12));

    // done, first disabled, then enabled while set
    desc = small_desc();
    expect_ok(desc);
    push(desc);
    wait_status(env.RegIrqStatus, 32'h1);
    env.wait_cycles(4);
    if (env.apb_vif.irq_done || env.apb_vif.irq_error)
      gw_tb_log::error("interrupt pin high while disabled");
    env.write(env.RegIrqEnable, 32'h1);
    env.wait_cycles(2);
    if (!env.apb_vif.irq_done) gw_tb_log::error("irq_done low with DONE set and enabled");
    env.write(env.RegIrqEnable, 32'h0);
    env.wait_cycles(2);
    if (env.apb_vif.irq_done) gw_tb_log::error("irq_done high with DONE set and disabled");
    env.write(env.RegIrqEnable, 32'h1);
    env.wait_cycles(2);
    if (!env.apb_vif.irq_done) gw_tb_log::error("irq_done low with DONE enabled again");
    env.write(env.RegIrqStatus, 32'h1);
    env.wait_cycles(2);
    if (env.apb_vif.irq_done) gw_tb_log::error("irq_done high after DONE was cleared");
    env.collect(1);
    env.wait_idle();

    // done rising when the record is written
    env.write(env.RegIrqEnable, 32'h3);
    desc = small_desc();
    expect_ok(desc);
    push(desc);
    while (!env.apb_vif.irq_done && env.cycle - env.last_push_cycle < 200000) env.wait_cycles(1);
    env.read(env.RegIrqStatus, value);
    if (value != 32'h1) gw_tb_log::error($sformatf("IRQ_STATUS %08h with irq_done high", value));
    env.read(env.RegRecInfo, value);
    if (!value[31]) gw_tb_log::error("irq_done high without a record held");
    if (env.apb_vif.irq_error) gw_tb_log::error("irq_error high after an OK record");
    env.wait_idle();

    // error from a malformed push, disabled and then enabled
    env.write(env.RegIrqEnable, 32'h1);
    desc = small_desc();
    desc.pack(words);
    words[7][10:0] = 11'd0;
    env.push_words(words, refused, code);
    if (!refused || code != 5) gw_tb_log::error($sformatf("push of C 0 refused with check %0d", code));
    env.wait_cycles(2);
    if (env.apb_vif.irq_error) gw_tb_log::error("irq_error high while disabled");
    env.write(env.RegIrqEnable, 32'h2);
    env.wait_cycles(2);
    if (!env.apb_vif.irq_error) gw_tb_log::error("irq_error low after a malformed push");
    env.write(env.RegIrqEnable, 32'h0);
    env.wait_cycles(2);
    if (env.apb_vif.irq_error) gw_tb_log::error("irq_error high with ERROR set and disabled");
    env.write(env.RegIrqEnable, 32'h2);
    env.wait_cycles(2);
    if (!env.apb_vif.irq_error) gw_tb_log::error("irq_error low with ERROR enabled again");
    env.write(env.RegErrStatus, 32'h1);
    env.wait_cycles(2);
    if (!env.apb_vif.irq_error) gw_tb_log::error("irq_error low before IRQ_STATUS.ERROR is cleared");
    env.write(env.RegIrqStatus, 32'h2);
    env.wait_cycles(2);
    if (env.apb_vif.irq_error) gw_tb_log::error("irq_error high after ERROR was cleared");

    // error from an SLVERR record, with both enabled
    env.write(env.RegIrqEnable, 32'h3);
    desc = small_desc();
    range.low = desc.in_address(desc.channels - 1, desc.height - 1, desc.width - 1);
    range.high = range.low;
    range.on_read = 1;
    range.on_write = 0;
    range.resp = 2'b10;
    env.plan.error_ranges.push_back(range);
    allow_output(desc);
    expect_record(desc.tag, gw_tb_env::CauseSlverr, -1);
    push(desc);
    while (!env.apb_vif.irq_error && env.cycle - env.last_push_cycle < 200000) env.wait_cycles(1);
    if (!env.apb_vif.irq_done) gw_tb_log::error("irq_done low with the error record");
    env.read(env.RegIrqStatus, value);
    if (value != 32'h3) gw_tb_log::error($sformatf("IRQ_STATUS %08h after an SLVERR record", value));
    env.wait_idle();
    env.wait_cycles(2);
    if (env.apb_vif.irq_done || env.apb_vif.irq_error)
      gw_tb_log::error("interrupt pin high after IRQ_STATUS was cleared");
    env.conclude();
  endtask

  task wait_status(bit [11:0] address, bit [31:0] mask);
    bit [31:0] value;
    int polls;
    do begin
      env.read(address, value);
      polls++;
    end while ((value & mask) == 0 && polls < 20000);
    if ((value & mask) == 0) gw_tb_log::error($sformatf("register %03h never set %08h", address, mask));
  endtask

  // throughput under the conditions of the specification's performance section
  task performance();
    string kind;
    gw_nlu_tb_desc first;
    gw_nlu_tb_desc second;
    int func;
    int out16;
    int layout;
    if (!$value$plusargs("perf=%s", kind)) kind = "rate";
    if (!$value$plusargs("perf_func=%d", func)) func = FUNC_SIGMOID;
    if (!$value$plusargs("perf_out16=%d", out16)) out16 = 0;
    if (!$value$plusargs("perf_layout=%d", layout)) layout = LAYOUT_PLANAR;
    env.plan.rd_latency_min = 50;
    env.plan.rd_latency_max = 300;
    env.plan.wr_latency_min = 50;
    env.plan.wr_latency_max = 300;
    env.plan.stall = 10;
    env.plan.timeout = 2_000_000;
    env.configure_from_plusargs();
    env.reset(rng.range(2, 12));
    env.write(env.RegIrqEnable, 32'h3);
    gw_tb_log::info($sformatf("perf case %s function %0d out16 %0d layout %0d", kind, func, out16,
                              layout));
    case (kind)
      // the second reads the first one's output
      "dependent": begin
        first = make_desc(func, 0, 56, 56, 16, layout);
        second = make_desc(func == FUNC_SIGMOID ? FUNC_TANH : FUNC_SIGMOID, 0, 56, 56, 16, layout);
        second.in_base = first.out_base;
        expect_ok(first);
        expect_ok(second);
      end
      "back_to_back": begin
        for (int i = 0; i < 4; i++)
          expect_ok(make_desc(out16 ? i % 2 : (func + i) % 4, 1'(out16), 56, 56, 16, layout));
      end
      // one, two or three one-element descriptors between two long ones
      "short_between", "two_short_between", "three_short_between": begin
        int shorts = (kind == "short_between") ? 1 : (kind == "two_short_between") ? 2 : 3;
        expect_ok(make_desc(FUNC_SIGMOID, 0, 56, 56, 64, layout));
        for (int i = 0; i < shorts; i++) expect_ok(make_desc(FUNC_SIGMOID, 0, 1, 1, 1, layout));
        expect_ok(make_desc(FUNC_SIGMOID, 0, 56, 56, 64, layout));
      end
      default: expect_ok(make_desc(func, 1'(out16), 56, 56, 64, layout));
    endcase
    foreach (descs[i]) begin
      env.perf.add(descs[i]);
      push(descs[i]);
    end
    env.conclude();
    case (kind)
      "dependent": env.perf.report_dependent(0, 1, env.plan.rd_latency_min + env.plan.wr_latency_min);
      "back_to_back": for (int i = 0; i + 1 < descs.size(); i++) env.perf.report_idle(i, i + 1);
      "short_between", "two_short_between", "three_short_between": begin
        for (int i = 0; i + 1 < descs.size(); i++) env.perf.report_idle(i, i + 1);
        env.perf.report_gap(0, descs.size() - 1, 0);
      end
      default: env.perf.report_rate(0);
    endcase
  endtask
endclass
