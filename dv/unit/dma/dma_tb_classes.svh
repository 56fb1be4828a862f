  localparam int BEAT = AXI_STRB_W;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR @%0d: %s", cycle, msg);
    end
  endfunction

  function automatic int unsigned rand_range(int unsigned lo, int unsigned hi);
    return lo + ($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  // memory not written by the testbench reads as a hash of its address
  function automatic logic [7:0] mem_pattern(longint unsigned addr);
    logic [31:0] x;
    x = 32'(addr) * 32'h9E37_79B1;
    x = x ^ (x >> 15) ^ 32'h5A;
    x = x * 32'h85EB_CA6B;
    return x[23:16];
  endfunction

  typedef struct packed {
    logic [63:0] lo;
    logic [63:0] hi;
    axi_resp_e resp;
    logic on_read;
    logic on_write;
  } err_range_t;

  typedef struct packed {
    logic write;
    logic [63:0] addr;
    axi_resp_e resp;
  } err_report_t;

  // AXI memory model
  class axi_mem;
    virtual gw_axi_if axi;
    err_range_t ranges[$];
    int unsigned stall = 10;
    int unsigned rd_lat_min = 50;
    int unsigned rd_lat_max = 300;
    int unsigned wr_lat_min = 50;
    int unsigned wr_lat_max = 300;

    typedef struct packed {
      logic [63:0] addr;
      logic [31:0] len;
      logic [31:0] due;
      logic [31:0] beat;
    } burst_t;

    burst_t rd_q[$];
    burst_t aw_q[$];
    burst_t b_q[$];
    logic [7:0] written[longint unsigned];
    int unsigned write_count[longint unsigned];
    err_report_t expected_errs[$];
    longint unsigned ar_log[$];
    int unsigned ar_len_log[$];
    int unsigned ar_start[$];
    int unsigned ar_valid_since;
    bit ar_was_valid;
    int unsigned aw_valid_since;
    bit aw_was_valid;
    longint unsigned aw_log[$];
    int unsigned aw_start[$];
    int unsigned rd_outstanding;
    int unsigned wr_outstanding;
    int unsigned rd_outstanding_max;
    int unsigned wr_outstanding_max;
    int unsigned r_beats;
    int unsigned first_r;
    int unsigned last_r;
    int unsigned first_ar;
    int unsigned strobe_off_beats;
    int unsigned w_beats;
    int unsigned first_w;
    int unsigned last_w;
    int unsigned w_valid_since;
    bit w_was_valid;
    longint unsigned w_log_addr[$];
    bit w_log_strobed[$];
    int unsigned w_log_start[$];
    bit r_valid;
    bit b_valid;
    bit burst_err;
    bit aw_waits_for_w;

    typedef struct packed {
      logic [AXI_DATA_W-1:0] data;
      logic [AXI_STRB_W-1:0] strb;
      logic last;
      logic [31:0] since;
    } w_beat_t;

    w_beat_t w_early[$];
    int unsigned early_beats;
    int unsigned early_bursts;

    function new(virtual gw_axi_if axi);
      this.axi = axi;
    endfunction

    function void reset();
      rd_q.delete();
      aw_q.delete();
      b_q.delete();
      w_early.delete();
      aw_waits_for_w = 0;
      rd_outstanding = 0;
      wr_outstanding = 0;
      r_valid = 0;
      b_valid = 0;
      burst_err = 0;
      ar_was_valid = 0;
      aw_was_valid = 0;
      w_was_valid = 0;
      axi.arready <= 1'b0;
      axi.awready <= 1'b0;
      axi.wready <= 1'b0;
      axi.rvalid <= 1'b0;
      axi.bvalid <= 1'b0;
      axi.rid <= '0;
      axi.bid <= '0;
      axi.rlast <= 1'b0;
      axi.rresp <= '0;
      axi.bresp <= '0;
      axi.rdata <= '0;
    endfunction

    function void clear_logs();
      written.delete();
      write_count.delete();
      expected_errs.delete();
      ar_log.delete();
      ar_len_log.delete();
      ar_start.delete();
      aw_log.delete();
      aw_start.delete();
      ranges.delete();
      rd_outstanding_max = 0;
      wr_outstanding_max = 0;
      r_beats = 0;
      first_r = 0;
      last_r = 0;
      first_ar = 0;
      strobe_off_beats = 0;
      w_beats = 0;
      first_w = 0;
      last_w = 0;
      w_log_addr.delete();
      w_log_strobed.delete();
      w_log_start.delete();
      early_beats = 0;
      early_bursts = 0;
    endfunction

    function axi_resp_e resp_of(longint unsigned lo, longint unsigned hi, bit write);
      foreach (ranges[i]) begin
        if ((write ? ranges[i].on_write : ranges[i].on_read) && lo <= ranges[i].hi
            && hi >= ranges[i].lo) begin
          return ranges[i].resp;
        end
      end
      return RESP_OKAY;
    endfunction

    function logic [7:0] read_byte(longint unsigned addr);
      if (written.exists(addr)) begin
        return written[addr];
      end
      return mem_pattern(addr);
    endfunction

    // every handshake below is the one that completes at this edge
    function void step();
      bit ar_take;
      bit aw_take;
      bit w_take;
      bit r_take;
      bit b_take;
      burst_t burst;

      ar_take = axi.arvalid && axi.arready;
      aw_take = axi.awvalid && axi.awready;
      w_take = axi.wvalid && axi.wready;
      r_take = axi.rvalid && axi.rready;
      b_take = axi.bvalid && axi.bready;

      // a W beat belongs to an accepted AW still short of beats, or else to the AW on offer
      // while no whole burst has gone ahead of it
      if (axi.wvalid && aw_q.size() == 0 && !(axi.awvalid && !w_burst_ahead())) begin
        fail(axi.awvalid ? "W more than one burst ahead of the AW handshakes" :
                 "WVALID without an AW");
      end

      // address logs, with the cycle in which each burst was first offered
      if (axi.arvalid && !ar_was_valid) begin
        ar_valid_since = cycle;
      end
      ar_was_valid = axi.arvalid && !axi.arready;
      if (axi.awvalid && !aw_was_valid) begin
        aw_valid_since = cycle;
      end
      aw_was_valid = axi.awvalid && !axi.awready;
      if (axi.wvalid && !w_was_valid) begin
        w_valid_since = cycle;
      end
      w_was_valid = axi.wvalid && !axi.wready;

      if (ar_take) begin
        burst.addr = axi.araddr;
        burst.len = axi.arlen + 1;
        burst.due = cycle + rand_range(rd_lat_min, rd_lat_max);
        burst.beat = 0;
        rd_q.push_back(burst);
        ar_log.push_back(burst.addr);
        ar_len_log.push_back(burst.len);
        ar_start.push_back(ar_valid_since);
        if (ar_log.size() == 1) begin
          first_ar = cycle;
        end
        rd_outstanding++;
        if (rd_outstanding > rd_outstanding_max) begin
          rd_outstanding_max = rd_outstanding;
        end
        if (resp_of(burst.addr, burst.addr + BEAT * burst.len - 1, 0) != RESP_OKAY) begin
          for (int b = 0; b < burst.len; b++) begin
            axi_resp_e resp;
            resp = resp_of(burst.addr + BEAT * b, burst.addr + BEAT * b + BEAT - 1, 0);
            if (resp != RESP_OKAY) begin
              expected_errs.push_back('{0, burst.addr, resp});
              break;
            end
          end
        end
      end

      if (aw_take) begin
        burst.addr = axi.awaddr;
        burst.len = axi.awlen + 1;
        burst.beat = 0;
        burst.due = 0;
        aw_q.push_back(burst);
        aw_log.push_back(burst.addr);
        aw_start.push_back(aw_valid_since);
        wr_outstanding++;
        if (wr_outstanding > wr_outstanding_max) begin
          wr_outstanding_max = wr_outstanding;
        end
      end

      // write data lands in memory, and a beat taken before its AW waits for it
      if (w_take) begin
        w_early.push_back('{axi.wdata, axi.wstrb, axi.wlast, w_valid_since});
        if (aw_q.size() == 0) begin
          early_beats++;
          early_bursts += axi.wlast;
        end
      end
      while (w_early.size() != 0 && aw_q.size() != 0) begin
        write_beat(w_early.pop_front());
      end

      // read data, in order
      if (r_take) begin
        r_beats++;
        if (r_beats == 1) begin
          first_r = cycle;
        end
        last_r = cycle;
        rd_q[0].beat++;
        if (rd_q[0].beat == rd_q[0].len) begin
          void'(rd_q.pop_front());
          rd_outstanding--;
        end
        r_valid = 0;
      end
      if (!r_valid && rd_q.size() != 0 && rd_q[0].due <= cycle && !chance(stall)) begin
        longint unsigned addr;
        addr = rd_q[0].addr + BEAT * rd_q[0].beat;
        r_valid = 1;
        axi.rvalid <= 1'b1;
        for (int b = 0; b < BEAT; b++) begin
          axi.rdata[8*b+:8] <= read_byte(addr + b);
        end
        axi.rresp <= resp_of(addr, addr + BEAT - 1, 0);
        axi.rlast <= (rd_q[0].beat + 1 == rd_q[0].len);
      end else if (!r_valid) begin
        axi.rvalid <= 1'b0;
        axi.rdata <= 'x;
      end

      // write responses, in order
      if (b_take) begin
        burst = b_q.pop_front();
        wr_outstanding--;
        b_valid = 0;
      end
      if (!b_valid && b_q.size() != 0 && b_q[0].due <= cycle) begin
        axi_resp_e resp;
        resp = resp_of(b_q[0].addr, b_q[0].addr + BEAT * b_q[0].len - 1, 1);
        b_valid = 1;
        axi.bvalid <= 1'b1;
        axi.bresp <= resp;
        if (resp != RESP_OKAY) begin
          expected_errs.push_back('{1, b_q[0].addr, resp});
        end
      end else if (!b_valid) begin
        axi.bvalid <= 1'b0;
      end

      axi.arready <= !chance(stall);
      axi.wready <= !chance(stall);

      // AWREADY waits for W: it rises only where WVALID is sure to be high (a beat held
      // without WREADY) or beats of the offered burst are already taken
      if (aw_waits_for_w) begin
        axi.awready <= !chance(stall) && (axi.wvalid && !axi.wready || w_early.size() != 0);
      end else begin
        axi.awready <= !chance(stall);
      end
    endfunction

    function bit w_burst_ahead();
      foreach (w_early[i]) begin
        if (w_early[i].last) begin
          return 1;
        end
      end
      return 0;
    endfunction

    function void write_beat(w_beat_t beat);
      longint unsigned addr;
      burst_t burst;
      addr = aw_q[0].addr + BEAT * aw_q[0].beat;
      w_beats++;
      if (w_beats == 1) begin
        first_w = cycle;
      end
      last_w = cycle;
      w_log_addr.push_back(addr);
      w_log_strobed.push_back(beat.strb != '0);
      w_log_start.push_back(beat.since);
      if (beat.strb == '0) begin
        strobe_off_beats++;
      end
      for (int b = 0; b < BEAT; b++) begin
        if (beat.strb[b]) begin
          written[addr+b] = beat.data[8*b+:8];
          if (write_count.exists(addr + b)) begin
            write_count[addr+b]++;
          end else begin
            write_count[addr+b] = 1;
          end
        end
      end
      aw_q[0].beat++;
      if (beat.last != (aw_q[0].beat == aw_q[0].len)) begin
        fail($sformatf("WLAST wrong at beat %0d of %0d", aw_q[0].beat, aw_q[0].len));
      end
      if (aw_q[0].beat == aw_q[0].len) begin
        burst = aw_q.pop_front();
        burst.due = cycle + rand_range(wr_lat_min, wr_lat_max);
        b_q.push_back(burst);
      end
    endfunction

    function bit quiet();
      return rd_q.size() == 0 && aw_q.size() == 0 && b_q.size() == 0 && w_early.size() == 0;
    endfunction
  endclass

  // output buffer with in-order responses
  class obuf_model;
    virtual gw_obuf_rd_if obuf;
    logic [WORD_W-1:0] words[OBUF_WORDS];
    int unsigned ready_percent = 80;
    int unsigned lat_min = 1;
    int unsigned lat_max = 4;
    typedef struct packed {
      logic [31:0] due;
      logic [WORD_W-1:0] data;
    } rsp_t;
    rsp_t rsp_q[$];
    int unsigned served;

    function new(virtual gw_obuf_rd_if obuf);
      this.obuf = obuf;
      foreach (words[i]) begin
        for (int k = 0; k < WORD_W / 32; k++) begin
          words[i][32*k+:32] = $urandom;
        end
      end
    endfunction

    function void reset();
      rsp_q.delete();
      served = 0;
      obuf.req_ready <= 1'b0;
      obuf.rsp_valid <= 1'b0;
    endfunction

    function logic [7:0] row_byte(logic [OBUF_AW-1:0] src, int unsigned row_bytes, int row,
                                  int unsigned k, bit across = 0);
      int unsigned words_per_row;
      logic [OBUF_LAW-1:0] local_addr;
      logic [OBUF_AW-OBUF_LAW-1:0] bank;
      words_per_row = (row_bytes + WORD_BYTES - 1) / WORD_BYTES;
      local_addr = OBUF_LAW'(src[OBUF_LAW-1:0] + (across ? 0 : row * words_per_row) + k / WORD_BYTES);
      bank = src[OBUF_AW-1:OBUF_LAW] + (across ? row : 0);
      return words[{bank, local_addr}][8*(k%WORD_BYTES)+:8];
    endfunction

    function void step();
      rsp_t rsp;
      if (obuf.req_valid && obuf.req_ready) begin
        int unsigned last_due;
        last_due = (rsp_q.size() != 0) ? rsp_q[$].due : 0;
        rsp.due = cycle + rand_range(lat_min, lat_max);
        if (rsp.due <= last_due) begin
          rsp.due = last_due + 1;
        end
        rsp.data = words[obuf.req_addr];
        rsp_q.push_back(rsp);
      end
      if (rsp_q.size() != 0 && rsp_q[0].due <= cycle + 1) begin
        rsp = rsp_q.pop_front();
        served++;
        obuf.rsp_valid <= 1'b1;
        obuf.rsp_data <= rsp.data;
      end else begin
        obuf.rsp_valid <= 1'b0;
        obuf.rsp_data <= 'x;
      end
      obuf.req_ready <= chance(ready_percent);
    endfunction
  endclass

  typedef struct packed {
    logic [STORE_AW-1:0] addr;
    logic [WORD_W-1:0] data;
    logic [31:0] bytes;
    logic line_end;
    logic req_end;
    logic [LAYER_W-1:0] layer;
    logic err;
  } fill_exp_t;

  // fill sink with random ready and an in-order check
  class fill_sink;
    virtual gw_fill_if fill;
    string name;
    int unsigned ready_percent = 80;
    fill_exp_t expected[$];
    logic [QUEUE_DEPTH-1:0] squashed;
    int unsigned received;
    int unsigned dropped;

    function new(virtual gw_fill_if fill, string name);
      this.fill = fill;
      this.name = name;
    endfunction

    function void reset();
      expected.delete();
      squashed = '0;
      received = 0;
      dropped = 0;
      fill.ready <= 1'b0;
    endfunction

    function bit same_word(fill_exp_t exp);
      if (fill.addr != exp.addr || fill.line_end != exp.line_end || fill.req_end != exp.req_end
          || fill.layer != exp.layer || fill.err != exp.err) begin
        return 0;
      end
      for (int b = 0; b < exp.bytes; b++) begin
        if (fill.data[8*b+:8] != exp.data[8*b+:8]) begin
          return 0;
        end
      end
      return 1;
    endfunction

    function void step();
      if (fill.valid && fill.ready) begin
        received++;
        while (expected.size() != 0 && squashed[expected[0].layer] && !same_word(expected[0])) begin
          void'(expected.pop_front());
          dropped++;
        end
        if (expected.size() == 0) begin
          fail($sformatf("%s: unexpected word at %0h", name, fill.addr));
        end else begin
          if (!same_word(expected[0])) begin
            fail($sformatf(
                 "%s: word %0d mismatch: got addr %0h le %0b re %0b layer %0d err %0b, expected addr %0h le %0b re %0b layer %0d err %0b bytes %0d",
                 name, received, fill.addr, fill.line_end, fill.req_end, fill.layer, fill.err,
                 expected[0].addr, expected[0].line_end, expected[0].req_end, expected[0].layer,
                 expected[0].err, expected[0].bytes));
          end
          void'(expected.pop_front());
        end
      end
      fill.ready <= chance(ready_percent);
    endfunction

    function bit finished();
      foreach (expected[i]) begin
        if (!squashed[expected[i].layer]) begin
          return 0;
        end
      end
      return 1;
    endfunction
  endclass

  // request drivers
  class rd_driver;
    virtual gw_rd_req_if rd;
    rd_req_t queue[$];
    int unsigned gap_percent = 20;
    int unsigned sent;

    function new(virtual gw_rd_req_if rd);
      this.rd = rd;
    endfunction

    function void reset();
      queue.delete();
      sent = 0;
      rd.valid <= 1'b0;
      rd.req <= '0;
    endfunction

    function void step();
      if (rd.valid && rd.ready) begin
        void'(queue.pop_front());
        sent++;
      end
      if (queue.size() != 0 && (rd.valid && !rd.ready || !chance(gap_percent))) begin
        rd.valid <= 1'b1;
        rd.req <= queue[0];
      end else begin
        rd.valid <= 1'b0;
      end
    endfunction
  endclass

  class wr_driver;
    virtual gw_wr_req_if wr;
    wr_req_t queue[$];
    bit across[$];
    bit expect_err[$];
    int unsigned gap_percent = 20;
    int unsigned sent;
    int unsigned src_done_count;
    int unsigned done_count;

    function new(virtual gw_wr_req_if wr);
      this.wr = wr;
    endfunction

    function void reset();
      queue.delete();
      across.delete();
      expect_err.delete();
      sent = 0;
      src_done_count = 0;
      done_count = 0;
      wr.valid <= 1'b0;
      wr.req <= '0;
      wr.across <= 1'b0;
    endfunction

    function void step();
      if (wr.valid && wr.ready) begin
        void'(queue.pop_front());
        void'(across.pop_front());
        sent++;
      end
      if (wr.src_done) begin
        src_done_count++;
        if (src_done_count > sent) begin
          fail("src_done before its request was accepted");
        end
      end
      if (wr.done) begin
        if (done_count >= expect_err.size()) begin
          fail("extra done pulse");
        end else if (wr.done_err != expect_err[done_count]) begin
          fail($sformatf("done_err of write request %0d is %0b", done_count, wr.done_err));
        end
        done_count++;
      end
      if (queue.size() != 0 && (wr.valid && !wr.ready || !chance(gap_percent))) begin
        wr.valid <= 1'b1;
        wr.req <= queue[0];
        wr.across <= across[0];
      end else begin
        wr.valid <= 1'b0;
      end
    endfunction
  endclass

