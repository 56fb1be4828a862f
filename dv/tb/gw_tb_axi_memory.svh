class gw_tb_burst;
  bit [31:0] address;
  int beats;
  int done;
  bit is_write;
  bit [1:0] resp;
  longint ready;
  bit [127:0] data[$];
  bit [15:0] strobe[$];
endclass

class gw_tb_axi_memory;
  virtual gw_tb_axi_if vif;
  gw_tb_mem memory;
  gw_tb_rng rng;
  gw_tb_plan plan;
  gw_tb_scoreboard board;

  gw_tb_burst reads[$];
  gw_tb_burst writes[$];
  gw_tb_burst responses[$];
  bit [127:0] early_data[$];
  bit [15:0] early_strobe[$];
  longint early_cycle[$];
  bit rvalid;
  bit bvalid;
  bit [31:0] error_addresses[$];
  longint read_beats;
  longint write_beats;
  bit reset_noise;
  bit dependent_ready;
  bit aw_waits_w;
  bit read_words_check;
  bit readable[bit [27:0]];
  int unreadable;

  // bursts and strobed beats that start more than eight cycles after the first error response
  longint error_cycle;
  gw_tb_burst late_bursts[$];
  bit [31:0] late_strobed[$];
  bit previous_arvalid;
  bit previous_arready;
  bit previous_awvalid;
  bit previous_awready;

  function new(virtual gw_tb_axi_if axi, gw_tb_mem mem, gw_tb_rng random, gw_tb_plan test_plan,
               gw_tb_scoreboard scoreboard);
    vif = axi;
    memory = mem;
    rng = random;
    plan = test_plan;
    board = scoreboard;
    dependent_ready = $test$plusargs("dependent_ready");
    aw_waits_w = $test$plusargs("aw_waits_w");
    read_words_check = $test$plusargs("read_words_check");
  endfunction

  function void mark_words(longint first, longint last);
    for (longint word = first >> 4; word <= last >> 4; word++) readable[28'(word)] = 1;
  endfunction

  // words that hold a byte of some descriptor's input, weight blob or parameter table
  virtual function void collect_readable();
    foreach (plan.actions[i]) begin
      bit [31:0] words[12];
      int width;
      int height;
      int channels;
      int out_channels;
      int kernel;
      longint groups;
      longint chunks;
      if (plan.actions[i].kind != ACT_DESC) continue;
      words = plan.actions[i].words;
      width = int'(words[8][9:0]);
      height = int'(words[8][25:16]);
      channels = int'(words[9][10:0]);
      out_channels = int'(words[9][26:16]);
      kernel = int'(words[10][1:0]);
      for (int c = 0; c < channels; c++)
        for (int y = 0; y < height; y++) begin
          longint start = longint'(words[0]) + longint'(c) * words[5] + longint'(y) * words[4];
          if (width > 0) mark_words(start, start + width - 1);
        end
      groups = kernel == 2 ? (channels + 15) / 16 : out_channels / 16;
      chunks = kernel == 0 ? (channels + 3) / 4 : kernel == 1 ? (channels + 35) / 36 : 1;
      if (groups > 0) begin
        mark_words(words[2], longint'(words[2]) + groups * chunks * (kernel == 2 ? 288 : 1152) - 1);
        mark_words(words[3], longint'(words[3]) + groups * 256 - 1);
      end
    end
    gw_tb_log::info($sformatf("reads checked against %0d readable words", readable.size()));
  endfunction

  function void check_read_words(bit [31:0] address, int beats);
    if (readable.size() == 0) collect_readable();
    for (int beat = 0; beat < beats; beat++) begin
      bit [31:0] word = address + 32'(16 * beat);
      if (!readable.exists(word[31:4]) && unreadable++ < 4)
        gw_tb_log::error($sformatf("read of word %08h, which holds no byte of any input, %s",
                                   word, "weight blob or parameter table"));
    end
  endfunction

  function bit [1:0] response(bit [31:0] address, int beats, bit is_read);
    longint last = longint'(address) + 16 * beats - 1;
    foreach (plan.error_ranges[i]) begin
      gw_tb_error_range_t range = plan.error_ranges[i];
      if (is_read ? !range.on_read : !range.on_write) continue;
      if (longint'(range.low) <= last && longint'(range.high) >= longint'(address)) begin
        error_addresses.push_back(address);
        return range.resp;
      end
    end
    return 2'b00;
  endfunction

  function bit idle();
    return reads.size() == 0 && writes.size() == 0 && responses.size() == 0 &&
        early_data.size() == 0;
  endfunction

  // the interconnect is reset with the block and drops every transaction
  function void reset();
    reads.delete();
    writes.delete();
    responses.delete();
    early_data.delete();
    early_strobe.delete();
    early_cycle.delete();
    rvalid = 0;
    bvalid = 0;
    error_cycle = 0;
    late_bursts.delete();
    late_strobed.delete();
    previous_arvalid = 0;
    previous_awvalid = 0;
    vif.arready <= 1'b0;
    vif.awready <= 1'b0;
    vif.wready <= 1'b0;
    vif.rvalid <= 1'b0;
    vif.bvalid <= 1'b0;

    // a bus that keeps offering transfers, which the block must not take while in reset
    if (reset_noise) begin
      vif.arready <= rng.coin();
      vif.awready <= rng.coin();
      vif.wready <= rng.coin();
      vif.rvalid <= rng.coin();
      vif.bvalid <= rng.coin();
      vif.rdata <= {rng.next(), rng.next(), rng.next(), rng.next()};
      vif.rresp <= 2'(rng.next());
      vif.rlast <= rng.coin();
      vif.bresp <= 2'(rng.next());
    end
  endfunction

  function void accept_write_beat(bit [127:0] data, bit [15:0] strobe, longint cycle);
    gw_tb_burst burst = writes[0];
    bit [31:0] address = burst.address + 32'(16 * burst.done);
    board.write_beat(address, data, strobe);
    if (after_error(cycle) && strobe != 0) late_strobed.push_back(address);
    burst.data.push_back(data);
    burst.strobe.push_back(strobe);
    burst.done++;
    write_beats++;
    if (burst.done == burst.beats) begin
      void'(writes.pop_front());
      responses.push_back(burst);
    end
  endfunction

  function bit after_error(longint cycle);
    return error_cycle != 0 && cycle > error_cycle + 8;
  endfunction

  function void note_new_bursts(longint cycle);
    gw_tb_burst burst;
    if (vif.arvalid && !(previous_arvalid && !previous_arready) && after_error(cycle)) begin
      burst = new();
      burst.address = vif.araddr;
      burst.beats = int'(vif.arlen) + 1;
      late_bursts.push_back(burst);
    end
    if (vif.awvalid && !(previous_awvalid && !previous_awready) && after_error(cycle)) begin
      burst = new();
      burst.address = vif.awaddr;
      burst.beats = int'(vif.awlen) + 1;
      burst.is_write = 1;
      late_bursts.push_back(burst);
    end
    previous_arvalid = vif.arvalid;
    previous_arready = vif.arready;
    previous_awvalid = vif.awvalid;
    previous_awready = vif.awready;
  endfunction

  function void step(longint cycle);
    bit arready;
    bit awready;
    bit wready;
    if (!vif.rst_n) begin
      reset();
      return;
    end
    note_new_bursts(cycle);

    // read address
    if (vif.arvalid && vif.arready) begin
      gw_tb_burst burst = new();
      burst.address = vif.araddr;
      burst.beats = int'(vif.arlen) + 1;
      burst.resp = response(burst.address, burst.beats, 1);
      burst.ready = cycle + longint'(rng.range(plan.rd_latency_min, plan.rd_latency_max));
      if (read_words_check) check_read_words(burst.address, burst.beats);
      reads.push_back(burst);
    end

    // write address, then any data that came ahead of it, each beat with its own cycle
    if (vif.awvalid && vif.awready) begin
      gw_tb_burst burst = new();
      burst.address = vif.awaddr;
      burst.beats = int'(vif.awlen) + 1;
      burst.resp = response(burst.address, burst.beats, 0);
      writes.push_back(burst);
    end
    if (vif.wvalid && vif.wready) begin
      early_data.push_back(vif.wdata);
      early_strobe.push_back(vif.wstrb);
      early_cycle.push_back(cycle);
    end
    while (early_data.size() > 0 && writes.size() > 0)
      accept_write_beat(early_data.pop_front(), early_strobe.pop_front(), early_cycle.pop_front());
    foreach (responses[i])
      if (responses[i].ready == 0)
        responses[i].ready = cycle + longint'(rng.range(plan.wr_latency_min, plan.wr_latency_max));

    // read data, in order, sampled from memory as each beat is sent
    if (rvalid && vif.rready) begin
      if (reads[0].resp != 2'b00 && error_cycle == 0) error_cycle = cycle;
      reads[0].done++;
      read_beats++;
      if (reads[0].done == reads[0].beats) void'(reads.pop_front());
      rvalid = 0;
    end
    if (!rvalid && reads.size() > 0 && reads[0].ready <= cycle && !rng.percent(plan.stall)) begin
      gw_tb_burst burst = reads[0];
      rvalid = 1;
      vif.rdata <= memory.read_word(burst.address + 32'(16 * burst.done));
      vif.rresp <= burst.resp;
      vif.rlast <= burst.done == burst.beats - 1;
    end else if (!rvalid) begin
      vif.rdata <= {rng.next(), rng.next(), rng.next(), rng.next()};
      vif.rresp <= 2'(rng.next());
      vif.rlast <= rng.coin();
    end
    vif.rvalid <= rvalid;
    vif.rid <= 4'h0;

    // write response, which makes the burst's data visible
    if (bvalid && vif.bready) begin
      gw_tb_burst burst = responses.pop_front();
      if (burst.resp != 2'b00 && error_cycle == 0) error_cycle = cycle;
      if (burst.resp == 2'b00)
        foreach (burst.data[i])
          memory.write_word(burst.address + 32'(16 * i), burst.data[i], burst.strobe[i]);
      bvalid = 0;
    end
    if (!bvalid && responses.size() > 0 && responses[0].ready <= cycle) begin
      bvalid = 1;
      vif.bresp <= responses[0].resp;
    end else if (!bvalid) begin
      vif.bresp <= 2'(rng.next());
    end
    vif.bvalid <= bvalid;
    vif.bid <= 4'h0;

    // address and data readies
    arready = !rng.percent(plan.stall);
    awready = !rng.percent(plan.stall);
    wready = !rng.percent(plan.stall);

    // a subordinate that takes an address only while its response channel is free, and data
    // only for an address it already holds
    if (dependent_ready) begin
      arready &= !rvalid;
      awready &= !bvalid;
      if (!aw_waits_w) wready &= writes.size() > 0;
    end

    // AW waits for data of its own burst. With every accepted AW complete, a beat taken or held
    // at this edge belongs to the next AW, and a held beat stays valid in the next cycle.
    if (aw_waits_w)
      awready &= writes.size() == 0 && (early_data.size() > 0 || (vif.wvalid && !vif.wready));
    vif.arready <= arready;
    vif.awready <= awready;
    vif.wready <= wready;
  endfunction
endclass
