class gw_tb_directed;
  // cycles for which push_after_error holds responses to fill both outstanding limits
  localparam int SteerCycles = 50_000;

  gw_tb_env env;
  gw_tb_rng rng;
  gw_tb_layer layers[$];
  int pushed;

  function new(gw_tb_env environment);
    env = environment;
    rng = env.rng;
  endfunction

  function bit [31:0] allocate(longint size);
    bit [31:0] base;
    bit [31:0] near_page;

    // a jump to just below the next page must never move back over the last tensor
    if (rng.percent(15)) begin
      near_page = (env.next_free | 32'hfff) + 1 - 32'(rng.range(1, 200));
      if (near_page > env.next_free) env.next_free = near_page;
    end
    base = env.next_free + 32'(rng.range(16, 300));
    env.next_free = base + 32'(size);
    return base;
  endfunction

  function gw_tb_layer make_layer(int max_side, int max_channels, int fault = 0);
    gw_tb_layer layer = new();
    layer.shape(rng, max_side, max_channels);
    layer.pitches(rng);
    layer.fault = fault;
    layer.tag = 16'(rng.next());
    layer.in_base = allocate(layer.in_bytes());
    layer.wgt_base = allocate(layer.wgt_bytes());
    layer.param_base = allocate(layer.param_bytes());
    layer.out_base = allocate(layer.out_bytes());
    layer.fill_input(env.memory);
    layer.fill_weights(env.memory, rng);
    layer.fill_params(env.memory, rng);
    layers.push_back(layer);
    return layer;
  endfunction

  function void expect_ok(gw_tb_layer layer);
    gw_tb_record_t record;
    layer.expect_output(env.board);
    record.tag = layer.tag;
    record.cause = gw_tb_env::CauseOk;
    record.saturated = layer.saturation_count();
    env.board.records.push_back(record);
  endfunction

  function void expect_failed(gw_tb_layer layer, int cause);
    gw_tb_record_t record;
    env.board.allow(layer.out_base, layer.out_last());
    record.tag = layer.tag;
    record.cause = cause;
    record.saturated = layer.saturation_bound();
    env.board.records.push_back(record);
  endfunction

  task push(gw_tb_layer layer);
    bit [31:0] words[12];
    layer.words(words);
    gw_tb_log::info(layer.describe());
    env.push_desc(pushed++, words, 0);
  endtask

  // memory holds the layer's output, checked when a record shows it completed
  function void check_output(gw_tb_layer layer);
    int wrong;
    for (int c = 0; c < layer.out_channels; c++)
      for (int y = 0; y < layer.out_height; y++)
        for (int x = 0; x < layer.out_width; x++) begin
          bit [31:0] address = layer.out_base + 32'(c) * layer.out_ch_pitch +
              32'(y) * layer.out_row_pitch + 32'(x);
          if (env.memory.read_byte(address) != layer.value[c]) wrong++;
        end
    if (wrong > 0)
      gw_tb_log::error($sformatf("layer %04h completed with %0d wrong output bytes", layer.tag,
                                 wrong));
  endfunction

  task check_reset_values();
    bit [31:0] value;
    env.expect_read(env.RegId, env.IdValue, "ID");
    env.expect_read(env.RegCtrl, 0, "CTRL");
    env.expect_read(env.RegStatus, 0, "STATUS after reset");
    env.expect_read(env.RegIrqStatus, 0, "IRQ_STATUS after reset");
    env.expect_read(env.RegIrqEnable, 0, "IRQ_ENABLE after reset");
    env.expect_read(env.RegErrStatus, 0, "ERR_STATUS after reset");
    env.expect_read(env.RegErrLayer, 0, "ERR_LAYER after reset");
    env.expect_read(env.RegErrAddr, 0, "ERR_ADDR after reset");
    env.expect_read(env.RegErrCheck, 0, "ERR_CHECK after reset");
    env.read(env.RegCycle, value);
    if (value > 400) gw_tb_log::error($sformatf("CYCLE reads %0d soon after reset", value));
    for (int i = 0; i < 12; i++)
      env.expect_read(env.RegStaging + 12'(4 * i), 0, $sformatf("staging word %0d after reset", i));
    for (bit [11:0] a = env.RegRecInfo; a <= env.RegRecLastBeat; a += 4)
      env.expect_read(a, 0, "record register after reset");
  endtask

  function bit listed(bit [11:0] address);
    return address <= 12'h024 || (address >= 12'h040 && address <= 12'h070) ||
        (address >= 12'h080 && address <= 12'h098);
  endfunction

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
    env.write(env.RegIrqEnable, 32'h0);
    env.expect_read(env.RegIrqEnable, 32'h0, "IRQ_ENABLE cleared");

    // read-only and clear-on-write registers at rest
    env.write(env.RegId, rng.next());
    env.expect_read(env.RegId, env.IdValue, "ID after a write");
    env.write(env.RegStatus, 32'hffff_ffff);
    env.write(env.RegErrLayer, 32'hffff_ffff);
    env.write(env.RegErrAddr, 32'hffff_ffff);
    env.write(env.RegErrCheck, 32'hffff_ffff);
    env.write(env.RegIrqStatus, 32'hffff_ffff);
    env.write(env.RegErrStatus, 32'hffff_ffff);
    for (bit [11:0] a = env.RegRecInfo; a <= env.RegRecLastBeat; a += 4) env.write(a, rng.next());
    env.write(env.RegRecPop, rng.next());
    env.write(env.RegCtrl, 32'h0);
    env.expect_read(env.RegStatus, 0, "STATUS after writes to read-only registers");
    for (bit [11:0] a = env.RegIrqStatus; a <= env.RegErrCheck; a += 4)
      env.expect_read(a, 0, "status register after writes");
    for (bit [11:0] a = env.RegRecInfo; a <= env.RegRecLastBeat; a += 4)
      env.expect_read(a, 0, "record register after writes");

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

  task expect_refusal(input bit [31:0] words[12], input int code, input string what);
    bit refused;
    int got;
    bit [31:0] value;
    bit malformed = code >= 3;
    env.push_words(words, refused, got);
    if (!refused) begin
      gw_tb_log::error($sformatf("%s: push accepted, expected check %0d", what, code));
      return;
    end
    if (got != code) gw_tb_log::error($sformatf("%s: refused with check %0d, expected %0d", what,
                                               got, code));
    env.read(env.RegErrStatus, value);
    if (value[0] != malformed)
      gw_tb_log::error($sformatf("%s: ERR_STATUS %02h after check %0d", what, value, code));
    env.read(env.RegIrqStatus, value);
    if (value[1] != malformed)
      gw_tb_log::error($sformatf("%s: IRQ_STATUS %02h after check %0d", what, value, code));
    if (malformed) begin
      if (env.irq_enable[1] && !env.apb_vif.irq_error)
        gw_tb_log::error($sformatf("%s: irq_error low after a malformed push", what));
      env.write(env.RegErrStatus, 32'h1, 4'(rng.next()));
      env.write(env.RegIrqStatus, 32'h2, 4'(rng.next()));
      env.expect_read(env.RegErrStatus, 0, "ERR_STATUS after clearing MALFORMED");
      env.expect_read(env.RegErrCheck, code, "ERR_CHECK after clearing");
    end
  endtask

  task push_refusals();
    gw_tb_layer layer;
    bit [31:0] base[12];
    bit [31:0] words[12];
    bit refused;
    int code;
    bit [31:0] value;
    env.reset(rng.range(2, 12));
    env.write(env.RegIrqEnable, 32'h3);

    // check 1: abort with nothing in flight, then a push
    env.sample_abort();
    env.write(env.RegCtrl, 32'h1);
    do env.read(env.RegStatus, value); while (value[1]);
    env.expect_read(env.RegStatus, 0, "STATUS after an idle abort");
    env.expect_read(env.RegErrStatus, 32'h20, "ERR_STATUS after an idle abort");
    env.expect_read(env.RegIrqStatus, 0, "IRQ_STATUS after an idle abort");
    env.expect_read(env.RegRecInfo, 0, "REC_INFO after an idle abort");
    env.expect_read(env.RegErrLayer, 0, "ERR_LAYER after an idle abort");
    env.expect_read(env.RegErrAddr, 0, "ERR_ADDR after an idle abort");
    layer = make_layer(12, 20);
    expect_ok(layer);
    layer.words(words);
    expect_refusal(words, 1, "push after an idle abort");
    env.expect_read(env.RegErrStatus, 32'h20, "ERR_STATUS after a push refused by check 1");
    env.write(env.RegErrStatus, 32'h20);
    env.expect_read(env.RegErrStatus, 0, "ERR_STATUS after clearing ABORT");
    push(layer);

    // check 2: eight slots taken, with and without a malformed descriptor
    for (int i = 0; i < 7; i++) begin
      layer = make_layer(12, 20);
      expect_ok(layer);
      push(layer);
    end
    env.read(env.RegStatus, value);
    if (!value[2]) gw_tb_log::error($sformatf("STATUS %08h not FULL with eight slots taken", value));
    layer = make_layer(12, 20);
    expect_ok(layer);
    layer.words(words);
    expect_refusal(words, 2, "ninth push");
    words[10][1:0] = 2'd3;
    expect_refusal(words, 2, "ninth push with a malformed descriptor");
    env.collect(0);
    push(layer);
    env.collect(1);
    env.write(env.RegIrqStatus, 32'h3);

    // checks 3 to 9 on a legal 3x3 layer at fixed addresses
    base = '{32'h0001_0000, 32'h0002_0000, 32'h0003_0000, 32'h0004_0000, 8, 64, 8, 64,
             {16'd8, 16'd8}, {16'd16, 16'd8}, 32'h0000_0300, 32'h0000_1234};
    words = base;
    words[8][10] = 1'b1;
    expect_refusal(words, 3, "D_SHAPE bit 10");
    words = base;
    words[8][31] = 1'b1;
    expect_refusal(words, 3, "D_SHAPE bit 31");
    words = base;
    words[9][11] = 1'b1;
    expect_refusal(words, 3, "D_CHANNELS bit 11");
    words = base;
    words[9][27] = 1'b1;
    expect_refusal(words, 3, "D_CHANNELS bit 27");
    for (int b = 2; b < 32; b++) begin
      if (b inside {4, 5, 8, 9, 10, 11, [16:23]}) continue;
      words = base;
      words[10][b] = 1'b1;
      expect_refusal(words, 3, $sformatf("D_MODE bit %0d", b));
    end
    words = base;
    words[11][16+rng.range(0, 15)] = 1'b1;
    expect_refusal(words, 3, "D_TAG high bits");
    words = base;
    words[10][1:0] = 2'd3;
    expect_refusal(words, 3, "kernel 3");
    words = base;
    words[10][1:0] = 2'd3;
    words[8] = 0;
    expect_refusal(words, 3, "kernel 3 ahead of a zero width");

    words = base;
    words[8][9:0] = 0;
    expect_refusal(words, 4, "width 0");
    words = base;
    words[8][9:0] = 10'd513;
    expect_refusal(words, 4, "width 513");
    words = base;
    words[8][25:16] = 0;
    expect_refusal(words, 4, "height 0");
    words = base;
    words[8][25:16] = 10'(rng.range(513, 1023));
    expect_refusal(words, 4, "height above 512");
    words = base;
    words[9][10:0] = 0;
    expect_refusal(words, 4, "channels 0");
    words = base;
    words[9][10:0] = 11'd1025;
    expect_refusal(words, 4, "channels 1025");
    words = base;
    words[9][26:16] = 0;
    expect_refusal(words, 4, "output channels 0");
    words = base;
    words[9][26:16] = 11'd1040;
    expect_refusal(words, 4, "output channels 1040");

    words = base;
    words[9][26:16] = 11'd24;
    expect_refusal(words, 5, "3x3 with 24 output channels");
    words = base;
    words[10][1:0] = 2'd1;
    words[10][11:8] = 0;
    words[9][26:16] = 11'd8;
    expect_refusal(words, 5, "1x1 with 8 output channels");
    words = base;
    words[10][1:0] = 2'd2;
    words[9] = {5'd0, 11'd16, 5'd0, 11'd8};
    expect_refusal(words, 5, "depthwise with 16 of 8 channels");

    for (int b = 8; b < 12; b++) begin
      words = base;
      words[10][1:0] = 2'd1;
      words[10][11:8] = 0;
      words[10][b] = 1'b1;
      expect_refusal(words, 6, $sformatf("1x1 with pad bit %0d", b));
    end

    words = base;
    words[10][11:8] = 0;
    words[8] = {16'd8, 16'd2};
    expect_refusal(words, 7, "3x3 on width 2 without padding");
    words = base;
    words[10][11:8] = 0;
    words[8] = {16'd1, 16'd8};
    expect_refusal(words, 7, "3x3 on height 1 without padding");
    words = base;
    words[10][5] = 1'b1;
    words[8] = {16'd1, 16'd8};
    expect_refusal(words, 7, "pooled 3x3 with one output row");
    words = base;
    words[10] = 32'h0000_0f20;
    words[8] = {16'd1, 16'd1};
    expect_refusal(words, 7, "pooled 3x3 on a 1x1 map with padding");
    words = base;
    words[10] = 32'h0000_0021;
    words[8] = {16'd8, 16'd1};
    expect_refusal(words, 7, "pooled 1x1 on width 1");

    words = base;
    words[0] = 32'hffff_fe01;
    expect_refusal(words, 8, "input past the top of memory");
    words = base;
    words[5] = 32'h8000_0000;
    expect_refusal(words, 8, "input channel pitch past the top of memory");
    words = base;
    words[1] = 32'hffff_ff00;
    expect_refusal(words, 8, "output past the top of memory");
    words = base;
    words[2] = 32'hffff_fc00;
    expect_refusal(words, 8, "weights past the top of memory");
    words = base;
    words[3] = 32'hffff_ff80;
    expect_refusal(words, 8, "parameters past the top of memory");

    words = base;
    words[1] = words[0] + 32'(7 * 64 + 7 * 8 + 7);
    expect_refusal(words, 9, "output starting on the last input byte");
    words = base;
    words[1] = words[0] - 32'(15 * 64 + 7 * 8 + 5);
    expect_refusal(words, 9, "output ending on the first input byte");
    words = base;
    words[1] = words[2] + 32'(2 * 1152 - 1);
    expect_refusal(words, 9, "output over the weights");
    words = base;
    words[1] = words[3] + 32'd255;
    expect_refusal(words, 9, "output over the parameters");

    // check 1 takes precedence while an error is held
    env.write(env.RegCtrl, 32'h1);
    do env.read(env.RegStatus, value); while (value[1]);
    words = base;
    words[10][1:0] = 2'd3;
    expect_refusal(words, 1, "malformed push while ABORT is held");
    env.write(env.RegErrStatus, 32'h20);

    // two error bits held, cleared one at a time
    words = base;
    words[10][1:0] = 2'd3;
    env.push_words(words, refused, code);
    if (!refused || code != 3)
      gw_tb_log::error($sformatf("kernel 3 push: refused %0d with check %0d", refused, code));
    env.write(env.RegCtrl, 32'h1);
    do env.read(env.RegStatus, value); while (value[1]);
    env.expect_read(env.RegErrStatus, 32'h21, "ERR_STATUS with MALFORMED and ABORT");
    env.write(env.RegErrStatus, 32'h1, 4'(rng.next()));
    env.expect_read(env.RegErrStatus, 32'h20, "ERR_STATUS after clearing MALFORMED alone");
    layer = make_layer(12, 20);
    expect_ok(layer);
    layer.words(words);
    env.push_words(words, refused, code);
    if (!refused || code != 1)
      gw_tb_log::error($sformatf("push with ABORT still held: refused %0d with check %0d",
                                 refused, code));
    env.write(env.RegErrStatus, 32'h20, 4'(rng.next()));
    env.expect_read(env.RegErrStatus, 0, "ERR_STATUS after clearing ABORT");
    env.write(env.RegIrqStatus, 32'h3);
    push(layer);
    env.collect(1);
    env.expect_read(env.RegStatus, 0, "STATUS at the end");
  endtask

  task flat_layers();
    int count;
    int failing = -1;
    int cause;
    gw_tb_layer layer;
    if (!$value$plusargs("layers=%d", count)) count = 5;
    if (rng.percent(60)) failing = rng.range(0, count - 1);
    cause = rng.range(1, 4);
    env.reset(rng.range(2, 12));
    env.write(env.RegIrqEnable, 32'(rng.range(0, 3)));
    for (int i = 0; i < count; i++) begin
      if (i == failing) begin
        layer = make_layer(24, 40, cause <= 2 ? cause : 0);
        if (cause >= 3) plant_bus_error(layer, cause);
        expect_failed(layer, cause);
      end else if (failing >= 0 && i > failing) begin
        layer = make_layer(24, 40);
        expect_failed(layer, gw_tb_env::CauseCancelled);
      end else begin
        layer = make_layer(24, 40);
        expect_ok(layer);
      end
    end
    foreach (layers[i]) push(layers[i]);
    if (failing >= 0) begin
      env.wait_idle();
      if (cause >= 3) check_quiet_after_error(failing);
      layer = make_layer(24, 40);
      expect_ok(layer);
      push(layer);
    end
    env.conclude();
  endtask

  function bit touches(bit [31:0] address, int beats, bit [31:0] low, bit [31:0] high);
    return longint'(address) + 16 * beats - 1 >= longint'(low) && address <= high;
  endfunction

  // from eight cycles after the first error response the failing and later layers start no
  // burst and strobe no byte
  function void check_quiet_after_error(int failing);
    gw_tb_axi_memory axi = env.axi;
    if (axi.error_cycle == 0) begin
      gw_tb_log::error("no error response was handshaken");
      return;
    end
    for (int i = failing; i < layers.size(); i++) begin
      gw_tb_layer layer = layers[i];
      foreach (axi.late_bursts[j]) begin
        gw_tb_burst burst = axi.late_bursts[j];
        bit hit;
        if (burst.is_write) begin
          hit = touches(burst.address, burst.beats, layer.out_base, layer.out_last());
        end else begin
          hit = touches(burst.address, burst.beats, layer.in_base, layer.in_last()) ||
              touches(burst.address, burst.beats, layer.wgt_base,
                      layer.wgt_base + 32'(layer.wgt_bytes() - 1)) ||
              touches(burst.address, burst.beats, layer.param_base,
                      layer.param_base + 32'(layer.param_bytes() - 1));
        end
        if (hit)
          gw_tb_log::error($sformatf("%s burst at %08h of layer %04h started more than eight %s",
                                     burst.is_write ? "write" : "read", burst.address, layer.tag,
                                     "cycles after the first error response"));
      end
      foreach (axi.late_strobed[j])
        if (touches(axi.late_strobed[j], 1, layer.out_base, layer.out_last()))
          gw_tb_log::error($sformatf("strobed write beat at %08h of layer %04h after the error",
                                     axi.late_strobed[j], layer.tag));
    end
    gw_tb_log::info($sformatf("first error response at cycle %0d, %0d bursts and %0d strobed %s",
                              axi.error_cycle, axi.late_bursts.size(), axi.late_strobed.size(),
                              "beats later"));
  endfunction

  function void plant_bus_error(gw_tb_layer layer, int cause);
    gw_tb_error_range_t range;
    range.resp = cause == gw_tb_env::CauseSlverr ? 2'b10 : 2'b11;
    case (rng.range(0, 3))
      0: begin
        range.low = layer.in_base;
        range.high = layer.in_last();
        range.on_read = 1;
      end
      1: begin
        range.low = layer.wgt_base;
        range.high = layer.wgt_base + 32'(layer.wgt_bytes() - 1);
        range.on_read = 1;
      end
      2: begin
        range.low = layer.param_base;
        range.high = layer.param_base + 32'(layer.param_bytes() - 1);
        range.on_read = 1;
      end
      default: begin
        range.low = layer.out_base;
        range.high = layer.out_last();
        range.on_write = 1;
      end
    endcase
    env.plan.error_ranges.push_back(range);
    gw_tb_log::info($sformatf("layer %04h gets %s on %s %08h to %08h", layer.tag,
                              cause == gw_tb_env::CauseSlverr ? "SLVERR" : "DECERR",
                              range.on_read ? "reads" : "writes", range.low, range.high));
  endfunction

  task reset_mid_traffic();
    gw_tb_layer first;
    gw_tb_layer second;
    gw_tb_layer third;
    bit [31:0] words[12];
    int mode = rng.range(0, 2);
    longint start;
    env.reset(rng.range(2, 12));
    env.write(env.RegIrqEnable, 32'h3);
    first = make_layer(40, 48);
    second = make_layer(24, 40);
    third = make_layer(12, 20);
    env.board.allow(first.out_base, first.out_last());
    env.board.allow(second.out_base, second.out_last());
    env.board.allow(third.out_base, third.out_last());
    push(first);
    push(second);

    // the third layer is staged now and pushed as the reset starts
    third.words(words);
    env.stage(words);
    start = env.cycle;
    case (mode)
      0: while (env.monitor.r_beats == 0 && env.cycle - start < 100000) env.wait_cycles(1);
      1: wait_write_burst();
      default: ;
    endcase
    env.wait_cycles(rng.range(0, mode == 1 ? 2 : 400));
    gw_tb_log::info($sformatf("reset in mode %0d after %0d R and %0d W beats", mode,
                              env.monitor.r_beats, env.monitor.w_beats));
    env.board.records.delete();
    env.record_of_desc.delete();
    env.coverage.sample_event(3);
    reset_during_push(rng.range(2, 8), rng.coin());
    check_reset_values();
    env.write(env.RegIrqEnable, 32'h3);
    layers.delete();
    expect_ok(make_layer(24, 40));
    push(layers[0]);
    env.conclude();
  endtask

  task abort_during_write();
    gw_tb_layer first;
    gw_tb_layer second;
    gw_tb_layer third;
    bit [31:0] value;
    longint abort_cycle;
    env.reset(rng.range(2, 12));
    env.write(env.RegIrqEnable, 32'h3);
    first = make_layer(40, 48);
    second = make_layer(24, 40);
    env.board.allow(first.out_base, first.out_last());
    env.board.allow(second.out_base, second.out_last());
    push(first);
    push(second);
    wait_write_burst();
    env.wait_step();
    env.sample_abort();
    env.write(env.RegCtrl, 32'h1);
    abort_cycle = env.cycle;
    gw_tb_log::info($sformatf("abort after %0d W beats", env.monitor.w_beats));
    do env.read(env.RegStatus, value); while (value[1:0] != 0 && env.cycle - abort_cycle < 100000);
    if (value[1:0] != 0) begin
      gw_tb_log::error($sformatf(
                       "STATUS %08h long after the abort, %0d reads and %0d writes outstanding",
                       value, env.monitor.reads_outstanding, env.monitor.writes_outstanding));
      env.finish();
    end
    if (env.monitor.last_new_ar > abort_cycle + 8 || env.monitor.last_new_aw > abort_cycle + 8)
      gw_tb_log::error($sformatf("new burst at cycle %0d after the abort at %0d",
                                 env.monitor.last_new_ar > env.monitor.last_new_aw ?
                                 env.monitor.last_new_ar : env.monitor.last_new_aw, abort_cycle));
    if (!env.monitor.quiet()) gw_tb_log::error("AXI transactions outstanding after draining");

    // either layer may have completed before the abort reached it
    env.read(env.RegRecInfo, value);
    expect_record(first.tag, value[19:16] == 0 ? gw_tb_env::CauseOk : gw_tb_env::CauseAbort,
                  value[19:16] == 0 ? first.saturation_count() : first.saturation_bound());
    env.collect(0);
    env.read(env.RegRecInfo, value);
    expect_record(second.tag, value[19:16] == 0 ? gw_tb_env::CauseOk :
                  env.board.records[0].cause == 0 ? gw_tb_env::CauseAbort :
                  gw_tb_env::CauseCancelled,
                  value[19:16] == 0 ? second.saturation_count() : second.saturation_bound());
    env.collect(0);
    env.expect_read(env.RegErrStatus, 32'h20, "ERR_STATUS after the abort");
    if (env.board.records[0].cause == 0) check_output(first);
    if (env.board.records[1].cause == 0) check_output(second);
    env.wait_idle();

    third = make_layer(24, 40);
    expect_ok(third);
    push(third);
    env.conclude();
  endtask

  task push_after_error();
    gw_tb_layer layer;
    gw_tb_layer next;
    gw_tb_burst failing_burst;
    bit [31:0] words[12];
    bit [31:0] value;
    bit [31:0] err_status;
    bit refused;
    int code;
    int failing = -1;
    int read_max = env.monitor.read_outstanding_max;
    int write_max = env.monitor.write_outstanding_max;
    int rd_min;
    int rd_max;
    int wr_min;
    int wr_max;
    bit [1:0] resp = rng.coin() ? 2'b10 : 2'b11;
    int cause = resp == 2'b10 ? gw_tb_env::CauseSlverr : gw_tb_env::CauseDecerr;
    bit check_first = env.plan.seed[0];
    bit steering = 1;
    gw_tb_burst held;
    longint start;
    env.reset(rng.range(2, 12));
    env.write(env.RegIrqEnable, 32'h3);

    // long latencies so that both outstanding limits fill
    env.plan.rd_latency_min = 150;
    env.plan.rd_latency_max = 300;
    env.plan.wr_latency_min = 250;
    env.plan.wr_latency_max = 400;
    rd_min = env.plan.rd_latency_min;
    rd_max = env.plan.rd_latency_max;
    wr_min = env.plan.wr_latency_min;
    wr_max = env.plan.wr_latency_max;

    // a writer of much output, a reader of much input and one more layer
    for (int i = 0; i < 3; i++) begin
      layer = new();
      layer.kernel = 0;
      layer.stride = 1;
      layer.pool = 0;
      {layer.pad_top, layer.pad_bottom, layer.pad_left, layer.pad_right} = 4'hf;
      layer.width = i == 1 ? 56 : 40 + rng.range(0, 8);
      layer.height = i == 1 ? 56 : 40 + rng.range(0, 8);
      layer.channels = i == 1 ? 64 : rng.range(4, 8);
      layer.out_channels = i == 0 ? 64 : 16;
      layer.derive();
      layer.zero_point = 8'(rng.next());
      layer.pitches(rng);
      layer.tag = 16'(rng.next());
      layer.in_base = allocate(layer.in_bytes());
      layer.wgt_base = allocate(layer.wgt_bytes());
      layer.param_base = allocate(layer.param_bytes());
      layer.out_base = allocate(layer.out_bytes());
      layer.fill_input(env.memory);
      layer.fill_weights(env.memory, rng);
      layer.fill_params(env.memory, rng);
      layer.expect_output(env.board);
      layers.push_back(layer);
    end
    foreach (layers[i]) push(layers[i]);

    // Hold every B response, and with 8 writes out hold the oldest read of a later layer, so
    // that both limits fill however the block paces its requests. Without full limits by the
    // end of the hold, latencies go back to normal and the limits must fill on their own.
    start = env.cycle;
    env.plan.wr_latency_min = 1_000_000;
    env.plan.wr_latency_max = 1_000_000;
    while (failing < 0 && env.cycle - start < 400000) begin
      env.wait_cycles(1);
      if (steering && env.cycle - start >= SteerCycles) begin
        steering = 0;
        env.plan.wr_latency_min = wr_min;
        env.plan.wr_latency_max = wr_max;
        foreach (env.axi.responses[i])
          if (env.axi.responses[i].ready > env.cycle + wr_max)
            env.axi.responses[i].ready = env.cycle + longint'(rng.range(wr_min, wr_max));
        if (held != null) held.ready = env.cycle + longint'(rng.range(rd_min, rd_max));
        gw_tb_log::info($sformatf("%0d reads and %0d writes out after %0d cycles of holding",
                                  env.monitor.reads_outstanding, env.monitor.writes_outstanding,
                                  SteerCycles));
        held = null;
      end
      if (env.axi.rvalid || env.axi.bvalid || env.axi.reads.size() == 0) continue;
      if (env.axi.reads[0].done != 0 || later_read(env.axi.reads[0]) < 0) continue;
      if (steering && held == null && env.monitor.writes_outstanding == write_max) begin
        held = env.axi.reads[0];
        held.ready = env.cycle + 1_000_000;
        gw_tb_log::info($sformatf("read at %08h held with %0d reads and %0d writes out",
                                  held.address, env.monitor.reads_outstanding,
                                  env.monitor.writes_outstanding));
      end
      if (env.monitor.reads_outstanding == read_max && env.monitor.writes_outstanding == write_max)
        failing = later_read(env.axi.reads[0]);
    end
    if (failing < 0) begin
      gw_tb_log::error($sformatf("never %0d reads and %0d writes out with a later read first",
                                 read_max, write_max));
      env.finish();
    end
    if (held != null) held.ready = env.cycle + 1;

    // answer the head read with an error and hold every B response until it is taken
    failing_burst = env.axi.reads[0];
    failing_burst.resp = resp;
    env.axi.error_addresses.push_back(failing_burst.address);
    env.plan.wr_latency_min = 1_000_000;
    env.plan.wr_latency_max = 1_000_000;
    foreach (env.axi.responses[i]) env.axi.responses[i].ready = env.cycle + 1_000_000;
    gw_tb_log::info($sformatf("%s on the read at %08h of layer %04h, %0d reads and %0d writes out",
                              cause == gw_tb_env::CauseSlverr ? "SLVERR" : "DECERR",
                              failing_burst.address, layers[failing].tag,
                              env.monitor.reads_outstanding, env.monitor.writes_outstanding));
    for (int i = 0; i < 3; i++) begin
      if (i < failing) begin
        expect_record(layers[i].tag, gw_tb_env::CauseOk, layers[i].saturation_count());
      end else begin
        env.board.forget(layers[i].out_base, layers[i].out_last());
        expect_record(layers[i].tag, i == failing ? cause : gw_tb_env::CauseCancelled,
                      layers[i].saturation_bound());
      end
    end
    while (failing_burst.done == 0) env.wait_cycles(1);
    if (env.monitor.reads_outstanding != read_max || env.monitor.writes_outstanding != write_max)
      gw_tb_log::error($sformatf("%0d reads and %0d writes outstanding as the error was taken",
                                 env.monitor.reads_outstanding, env.monitor.writes_outstanding));
    env.plan.wr_latency_min = wr_min;
    env.plan.wr_latency_max = wr_max;
    foreach (env.axi.responses[i])
      env.axi.responses[i].ready = env.cycle + longint'(rng.range(wr_min, wr_max));

    // the next layer is staged while the block drains, and a push now is refused
    next = make_layer(24, 40);
    expect_ok(next);
    next.words(words);
    start = env.cycle;
    do env.read(env.RegStatus, value); while (!value[1] && env.cycle - start < 2000);
    if (!value[1])
      gw_tb_log::error($sformatf("STATUS %08h never shows DRAINING after the error", value));
    env.push_words(words, refused, code);
    if (!refused || code != 1)
      gw_tb_log::error($sformatf("push while draining: refused %0d, check %0d, expected check 1",
                                 refused, code));
    env.expect_read(env.RegErrStatus, 0, "ERR_STATUS after a push refused while draining");
    env.stage(words);

    // clear the error as soon as it is held and push at once
    start = env.cycle;
    do env.read(env.RegErrStatus, err_status);
    while (err_status == 0 && env.cycle - start < 400000);
    start = env.cycle;
    if (err_status != (32'h1 << cause))
      gw_tb_log::error($sformatf("ERR_STATUS %02h after the drain, expected %02h", err_status,
                                 32'h1 << cause));
    if (check_first) begin
      env.expect_read(env.RegErrLayer, {12'd0, 4'(cause), layers[failing].tag}, "ERR_LAYER");
      env.expect_read(env.RegErrAddr, failing_burst.address, "ERR_ADDR");
      env.expect_read(env.RegIrqStatus, 32'h3, "IRQ_STATUS after the drain");
      env.expect_read(env.RegStatus, 32'h0000_0300, "STATUS with three records held",
                      32'h0000_0fff);
    end
    env.write(env.RegErrStatus, err_status);
    env.apb.push(refused);
    env.last_push_cycle = env.cycle;
    if (refused) begin
      env.read(env.RegErrCheck, value);
      gw_tb_log::error($sformatf("push right after clearing ERR_STATUS refused with check %0d",
                                 value));
    end else begin
      env.slot_desc.push_back(pushed++);
      env.slot_refused.push_back(0);
    end
    gw_tb_log::info($sformatf("pushed %0d cycles after ERR_STATUS was read as set",
                              env.cycle - start));
    env.expect_read(env.RegErrStatus, 0, "ERR_STATUS after the push");
    env.expect_read(env.RegErrLayer, 0, "ERR_LAYER after clearing ERR_STATUS");
    env.expect_read(env.RegErrAddr, 0, "ERR_ADDR after clearing ERR_STATUS");

    // the held records, matched without the error registers that are now clear
    for (int i = 0; i < 3; i++) begin
      gw_tb_rec_regs_t record;
      bit valid;
      env.read_record(record, valid);
      if (!valid) begin
        gw_tb_log::error($sformatf("record %0d of the failed run missing", i));
        break;
      end
      env.write(env.RegRecPop, rng.next(), 4'(rng.next()));
      env.match_record(record);
    end
    for (int i = 0; i < failing; i++) check_output(layers[i]);
    env.conclude();
  endtask

  // index of the later layer of push_after_error whose ranges a read touches, or -1
  function int later_read(gw_tb_burst burst);
    bit [31:0] address = burst.address;
    bit [31:0] last = address + 32'(16 * burst.beats - 1);
    int owner = -1;
    for (int i = 1; i < 3; i++)
      if ((last >= layers[i].in_base && address <= layers[i].in_last()) ||
          (last >= layers[i].wgt_base &&
           address <= layers[i].wgt_base + 32'(layers[i].wgt_bytes() - 1)) ||
          (last >= layers[i].param_base &&
           address <= layers[i].param_base + 32'(layers[i].param_bytes() - 1)))
        owner = i;
    return owner;
  endfunction

  // reset that starts in the wait states of a push of the staged layer and holds the access and
  // the AXI inputs active
  task reset_during_push(int cycles, bit first_write);
    env.apb_vif.psel <= 1'b1;
    env.apb_vif.penable <= 1'b0;
    env.apb_vif.pwrite <= 1'b1;
    env.apb_vif.paddr <= env.RegPush;
    env.apb_vif.pwdata <= rng.next();
    env.apb_vif.pstrb <= 4'hf;
    @(posedge env.apb_vif.clk);
    env.apb_vif.penable <= 1'b1;
    repeat (rng.range(0, 3)) begin
      @(posedge env.apb_vif.clk);
      if (env.apb_vif.pready) break;
    end
    env.apb_vif.rst_n <= 1'b0;
    env.axi.reset_noise = 1;
    repeat (cycles) begin
      @(posedge env.apb_vif.clk);
      if (rng.coin()) begin
        env.apb_vif.paddr <= rng.coin() ? env.RegPush : env.RegIrqEnable;
        env.apb_vif.pwdata <= 32'hffff_ffff;
      end
    end

    // quiet inputs in the last reset cycle, so that nothing is pending as it ends
    env.axi.reset_noise = 0;
    env.apb.idle();
    @(posedge env.apb_vif.clk);
    env.staged_known = 0;
    env.irq_enable = 0;
    env.slot_desc.delete();
    env.slot_refused.delete();
    env.next_slot = 0;
    env.apb_vif.rst_n <= 1'b1;
    gw_tb_log::info($sformatf("reset of %0d cycles held a push and AXI traffic", cycles + 1));
    if (first_write) begin
      env.write(env.RegStaging + 12'h2c, 32'h0000_5a5a);
      env.expect_read(env.RegStaging + 12'h2c, 32'h0000_5a5a, "D_TAG written in the first cycle");
      env.write(env.RegStaging + 12'h2c, 32'h0);
    end else begin
      env.expect_read(env.RegId, env.id_value, "ID read in the first cycle");
    end
    layers.delete();
  endtask

  // a beat inside a burst, or any beat when bursts stay short
  task wait_write_burst();
    longint start = env.cycle;
    while (env.cycle - start < 400000) begin
      env.wait_cycles(1);
      if (env.axi_vif.wvalid && env.axi_vif.wready &&
          (!env.axi_vif.wlast || env.cycle - start > 5000))
        return;
    end
  endtask

  function void expect_record(bit [15:0] tag, int cause, longint saturated);
    gw_tb_record_t record;
    record.tag = tag;
    record.cause = cause;
    record.saturated = saturated;
    env.board.records.push_back(record);
  endfunction
endclass
