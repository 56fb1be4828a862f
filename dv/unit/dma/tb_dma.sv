module tb_dma;
  import gw_pkg::*;

  localparam int RD_SPLIT = RD_BURST_BEATS;
  localparam int WR_SPLIT = WR_BURST_BEATS;
  localparam int WATCHDOG = 500000;

  logic clk;
  logic rst_n;

  gw_axi_if axi ();
  gw_rd_req_if rd_req ();
  gw_wr_req_if wr_req ();
  gw_dma_ctl_if ctl ();
  gw_fill_if fill_act ();
  gw_fill_if fill_wgt ();
  gw_fill_if fill_param ();
  gw_obuf_rd_if obuf ();

  gw_dma u_dma (
      .clk(clk),
      .rst_n(rst_n),
      .axi(axi.manager),
      .rd_req(rd_req.dma),
      .wr_req(wr_req.dma),
      .ctl(ctl.dma),
      .fill_act(fill_act.source),
      .fill_wgt(fill_wgt.source),
      .fill_param(fill_param.source),
      .obuf(obuf.dma)
  );

  int unsigned cycle;
  int errors;

  `include "dma_tb_classes.svh"

  initial clk = 1'b0;
  always #1 clk = ~clk;

  axi_mem mem;
  obuf_model buffer;
  fill_sink sinks[3];
  rd_driver rd_drv;
  wr_driver wr_drv;

  // expected traffic
  longint unsigned exp_ar_addr[$];
  int unsigned exp_ar_len[$];
  longint unsigned exp_aw_addr[$];
  int unsigned exp_aw_len[$];
  logic [7:0] exp_bytes[longint unsigned];
  logic [LAYER_W-1:0] exp_layer[longint unsigned];
  rd_req_t rd_reqs[$];
  wr_req_t wr_reqs[$];
  err_report_t got_errs[$];
  logic [LAYER_W-1:0] got_err_layers[$];
  bit check_bursts;
  bit running;
  int unsigned squash_cycle;
  int unsigned test_start;
  int unsigned src_reads_needed;
  logic [QUEUE_DEPTH-1:0] squash_seen;
  string test_name;
  int test_errors;

  // one edge of the whole environment
  always @(posedge clk) begin
    cycle++;
    if (ctl.squash != squash_seen) begin
      squash_cycle = cycle;
    end
    squash_seen = ctl.squash;
    if (cycle - test_start > WATCHDOG) begin
      fail($sformatf("%s: watchdog", test_name));
      $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
    if (running) begin
      check_idle();
      check_err_port();
      check_bursts_issued();
      check_src_done();
      mem.step();
      buffer.step();
      foreach (sinks[c]) sinks[c].step();
      rd_drv.step();
      wr_drv.step();
    end
  end

  function automatic void check_idle();
    if (!rst_n) begin
      return;
    end
    if (ctl.rd_idle && (mem.rd_q.size() != 0 || axi.arvalid || fill_act.valid || fill_wgt.valid
        || fill_param.valid)) begin
      fail("rd_idle high with reads in flight");
    end
    if (ctl.wr_idle && (mem.aw_q.size() != 0 || mem.b_q.size() != 0 || axi.awvalid || axi.wvalid
        || obuf.req_valid || wr_drv.done_count != wr_drv.sent)) begin
      fail("wr_idle high with writes in flight");
    end
  endfunction

  // a request's src_done never comes before its buffer words are back
  function automatic void check_src_done();
    if (rst_n && wr_req.src_done) begin
      int unsigned k;
      k = wr_drv.src_done_count;
      if (k < wr_reqs.size() && !ctl.squash[wr_reqs[k].layer]) begin
        src_reads_needed += wr_reqs[k].rows * ((wr_reqs[k].row_bytes + WORD_BYTES - 1) / WORD_BYTES);
      end
      if (buffer.served < src_reads_needed) begin
        fail($sformatf(
             "src_done %0d after %0d buffer reads, %0d needed", k, buffer.served, src_reads_needed
             ));
      end
    end
  endfunction

  function automatic void check_err_port();
    if (rst_n && ctl.err_valid) begin
      got_errs.push_back('{ctl.err_write, ctl.err_addr, ctl.err_resp});
      got_err_layers.push_back(ctl.err_layer);
    end
  endfunction

  // bursts must match the greedy split of each request, in request order
  function automatic void check_bursts_issued();
    if (!rst_n || !check_bursts) begin
      return;
    end
    if (axi.arvalid && axi.arready) begin
      if (exp_ar_addr.size() == 0) begin
        fail($sformatf("unexpected AR %0h", axi.araddr));
      end else begin
        if (axi.araddr != exp_ar_addr[0] || axi.arlen + 1 != exp_ar_len[0]) begin
          fail($sformatf(
               "AR %0h len %0d, expected %0h len %0d",
               axi.araddr,
               axi.arlen + 1,
               exp_ar_addr[0],
               exp_ar_len[0]
               ));
        end
        void'(exp_ar_addr.pop_front());
        void'(exp_ar_len.pop_front());
      end
    end
    if (axi.awvalid && axi.awready) begin
      if (exp_aw_addr.size() == 0) begin
        fail($sformatf("unexpected AW %0h", axi.awaddr));
      end else begin
        if (axi.awaddr != exp_aw_addr[0] || axi.awlen + 1 != exp_aw_len[0]) begin
          fail($sformatf(
               "AW %0h len %0d, expected %0h len %0d",
               axi.awaddr,
               axi.awlen + 1,
               exp_aw_addr[0],
               exp_aw_len[0]
               ));
        end
        void'(exp_aw_addr.pop_front());
        void'(exp_aw_len.pop_front());
      end
    end
  endfunction

  function automatic void split(longint unsigned first, longint unsigned last, int unsigned limit,
                                ref longint unsigned addrs[$], ref int unsigned lens[$]);
    longint unsigned beat;
    longint unsigned end_beat;
    beat = first / BEAT;
    end_beat = last / BEAT;
    while (beat <= end_beat) begin
      longint unsigned len;
      len = limit;
      if (len > 256 - beat % 256) len = 256 - beat % 256;
      if (len > end_beat - beat + 1) len = end_beat - beat + 1;
      addrs.push_back(beat * BEAT);
      lens.push_back(int'(len));
      beat += len;
    end
  endfunction

  // queue a read and what it must deliver
  function automatic void add_read(rd_req_t r);
    int unsigned words_per_row;
    bit merged;
    merged = (r.pitch == ADDR_W'(r.row_bytes));
    words_per_row = (r.row_bytes + WORD_BYTES - 1) / WORD_BYTES;
    for (int i = 0; i < r.rows; i++) begin
      longint unsigned row_addr;
      row_addr = longint'(r.base) + longint'(i) * longint'(r.pitch);
      for (int w = 0; w < words_per_row; w++) begin
        fill_exp_t e;
        longint unsigned first;
        e.bytes = (r.row_bytes - w * WORD_BYTES > WORD_BYTES) ? WORD_BYTES :
            r.row_bytes - w * WORD_BYTES;
        first = row_addr + w * WORD_BYTES;
        e.addr = STORE_AW'(r.dest + i * r.store_step + w);
        e.data = '0;
        for (int b = 0; b < e.bytes; b++) begin
          e.data[8*b+:8] = mem.read_byte(first + b);
        end
        e.line_end = (w == words_per_row - 1);
        e.req_end = e.line_end && (i == r.rows - 1);
        e.layer = r.layer;
        e.err = mem.resp_of(first / BEAT * BEAT, (first + e.bytes - 1) / BEAT * BEAT + BEAT - 1,
                            0) != RESP_OKAY;
        sinks[r.client].expected.push_back(e);
      end
      if (!merged) begin
        split(row_addr, row_addr + r.row_bytes - 1, RD_SPLIT, exp_ar_addr, exp_ar_len);
      end
    end
    if (merged) begin
      split(r.base, longint'(r.base) + longint'(r.rows) * r.row_bytes - 1, RD_SPLIT, exp_ar_addr,
            exp_ar_len);
    end
    rd_reqs.push_back(r);
    rd_drv.queue.push_back(r);
  endfunction

  // queue a write and the bytes it must leave in memory
  function automatic void add_write(wr_req_t r, bit across = 0);
    bit merged;
    bit err;
    merged = (r.pitch == ADDR_W'(r.row_bytes));
    err = 0;
    for (int i = 0; i < r.rows; i++) begin
      longint unsigned row_addr;
      row_addr = longint'(r.base) + longint'(i) * longint'(r.pitch);
      for (int k = 0; k < r.row_bytes; k++) begin
        if (exp_bytes.exists(row_addr + k)) begin
          $fatal(1, "overlapping write requests in test");
        end
        exp_bytes[row_addr+k] = buffer.row_byte(r.src, r.row_bytes, i, k, across);
        exp_layer[row_addr+k] = r.layer;
      end
      if (mem.resp_of(
              row_addr / BEAT * BEAT, (row_addr + r.row_bytes - 1) / BEAT * BEAT + BEAT - 1, 1
          ) != RESP_OKAY) begin
        err = 1;
      end
      if (!merged) begin
        split(row_addr, row_addr + r.row_bytes - 1, WR_SPLIT, exp_aw_addr, exp_aw_len);
      end
    end
    if (merged) begin
      split(r.base, longint'(r.base) + longint'(r.rows) * r.row_bytes - 1, WR_SPLIT, exp_aw_addr,
            exp_aw_len);
    end
    wr_reqs.push_back(r);
    wr_drv.queue.push_back(r);
    wr_drv.across.push_back(across);
    wr_drv.expect_err.push_back(err);
  endfunction

  function automatic bit all_done();
    if (rd_drv.queue.size() != 0 || wr_drv.queue.size() != 0) return 0;
    foreach (sinks[c]) if (!sinks[c].finished()) return 0;
    if (wr_drv.done_count != wr_drv.expect_err.size()) return 0;
    if (wr_drv.src_done_count != wr_drv.expect_err.size()) return 0;
    if (!mem.quiet()) return 0;
    return ctl.rd_idle && ctl.wr_idle;
  endfunction

  task automatic apply_reset();
    running = 1'b0;
    rst_n = 1'b0;
    ctl.squash = '0;
    mem.reset();
    buffer.reset();
    foreach (sinks[c]) sinks[c].reset();
    rd_drv.reset();
    wr_drv.reset();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    running = 1'b1;
  endtask

  task automatic start_test(string name, int unsigned seed);
    test_name = name;
    test_errors = errors;
    test_start = cycle;
    src_reads_needed = 0;
    void'($urandom(seed));
    mem.clear_logs();
    exp_ar_addr.delete();
    exp_ar_len.delete();
    exp_aw_addr.delete();
    exp_aw_len.delete();
    exp_bytes.delete();
    exp_layer.delete();
    rd_reqs.delete();
    wr_reqs.delete();
    got_errs.delete();
    got_err_layers.delete();
    check_bursts = 1'b1;
    apply_reset();
    mem.stall = 10;
    mem.rd_lat_min = 50;
    mem.rd_lat_max = 300;
    mem.wr_lat_min = 50;
    mem.wr_lat_max = 300;
    foreach (sinks[c]) sinks[c].ready_percent = 80;
    buffer.ready_percent = 80;
    rd_drv.gap_percent   = 20;
    wr_drv.gap_percent   = 20;
  endtask

  task automatic wait_done(int unsigned limit);
    int unsigned start;
    start = cycle;
    while (!all_done()) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf(
             "%s: timeout, %0d read words and %0d write responses pending",
             test_name,
             sinks[0].expected.size() + sinks[1].expected.size() + sinks[2].expected.size(),
             wr_drv.expect_err.size() - wr_drv.done_count
             ));
        break;
      end
    end
    repeat (4) @(posedge clk);
  endtask

  // every expected byte written once, nothing else
  function automatic void check_memory(logic [QUEUE_DEPTH-1:0] squashed);
    foreach (mem.write_count[a]) begin
      if (!exp_bytes.exists(a)) begin
        fail($sformatf("byte %0h written outside every request", a));
      end else begin
        if (mem.write_count[a] != 1) begin
          fail($sformatf("byte %0h written %0d times", a, mem.write_count[a]));
        end
        if (mem.written[a] != exp_bytes[a]) begin
          fail($sformatf("byte %0h is %0h, expected %0h", a, mem.written[a], exp_bytes[a]));
        end
      end
    end
    foreach (exp_bytes[a]) begin
      if (!squashed[exp_layer[a]] && !mem.write_count.exists(a)) begin
        fail($sformatf("byte %0h not written", a));
      end
    end
  endfunction

  function automatic void check_errors();
    if (got_errs.size() != mem.expected_errs.size()) begin
      fail($sformatf("%0d error reports, expected %0d", got_errs.size(), mem.expected_errs.size()));
    end
    foreach (mem.expected_errs[i]) begin
      int found;
      found = -1;
      foreach (got_errs[j]) begin
        if (found < 0 && got_errs[j] == mem.expected_errs[i]) found = j;
      end
      if (found < 0) begin
        fail($sformatf(
             "missing error report write %0b addr %0h resp %0d",
             mem.expected_errs[i].write,
             mem.expected_errs[i].addr,
             mem.expected_errs[i].resp
             ));
      end else begin
        if (got_err_layers[found] != LAYER_W'(got_errs[found].addr >> 28)) begin
          fail($sformatf(
               "error report for %0h has layer %0d", got_errs[found].addr, got_err_layers[found]));
        end
        got_errs.delete(found);
        got_err_layers.delete(found);
      end
    end
  endfunction

  function automatic void end_test();
    if (!ctl.rd_idle || !ctl.wr_idle) begin
      fail("not idle at the end of the test");
    end
    if (check_bursts && (exp_ar_addr.size() != 0 || exp_aw_addr.size() != 0)) begin
      fail($sformatf("%0d AR and %0d AW bursts missing", exp_ar_addr.size(), exp_aw_addr.size()));
    end
    $display("%-24s %s  (%0d reads, %0d writes, max outstanding %0d/%0d, %0d cycles)", test_name,
             (errors == test_errors) ? "PASS" : "FAIL", rd_reqs.size(), wr_reqs.size(),
             mem.rd_outstanding_max, mem.wr_outstanding_max, cycle);
  endfunction

  function automatic rd_req_t make_read(
      client_e client, logic [LAYER_W-1:0] layer, longint unsigned base, int unsigned row_bytes,
      int unsigned rows, longint unsigned pitch, int unsigned dest);
    rd_req_t r;
    r.client = client;
    r.layer = layer;
    r.base = ADDR_W'(base);
    r.row_bytes = ROW_BYTES_W'(row_bytes);
    r.rows = ROWS_W'(rows);
    r.pitch = ADDR_W'(pitch);
    r.dest = STORE_AW'(dest);
    r.store_step = STORE_AW'((row_bytes + WORD_BYTES - 1) / WORD_BYTES);
    return r;
  endfunction

  function automatic wr_req_t make_write(logic [LAYER_W-1:0] layer, longint unsigned base,
                                         int unsigned row_bytes, int unsigned rows,
                                         longint unsigned pitch, int unsigned src);
    wr_req_t r;
    r.layer = layer;
    r.base = ADDR_W'(base);
    r.row_bytes = ROW_BYTES_W'(row_bytes);
    r.rows = ROWS_W'(rows);
    r.pitch = ADDR_W'(pitch);
    r.src = OBUF_AW'(src);
    return r;
  endfunction

  function automatic int unsigned pick_row_bytes();
    int unsigned sizes[$] = '{1, 2, 15, 16, 17, 31, 32, 33, 47, 48, 56, 63, 64, 65, 100, 224};
    if (chance(50)) return sizes[$urandom%sizes.size()];
    return rand_range(1, 300);
  endfunction

  // tests
  `include "dma_tests.svh"
  `include "dma_test_store_step.svh"

  initial begin
    mem = new(axi);
    buffer = new(obuf);
    sinks[CLIENT_ACT] = new(fill_act, "act");
    sinks[CLIENT_WGT] = new(fill_wgt, "wgt");
    sinks[CLIENT_PARAM] = new(fill_param, "param");
    rd_drv = new(rd_req);
    wr_drv = new(wr_req);
    running = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
    test_start = 0;
    errors = 0;

    test_page_rows();
    test_write_ranges();
    test_pitched_layer();
    test_idle();
    test_realign();
    test_merge_split();
    test_writes();
    test_write_strobes();
    test_read_squash();
    test_write_squash();
    test_squash_queued();
    test_errors_rd_wr();
    test_reset_traffic();
    test_perf();
    test_store_step();
    test_aw_waits_for_w();

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
