typedef struct packed {
  bit [3:0] id;
  bit [31:0] address;
  bit [7:0] len;
  bit [2:0] size;
  bit [1:0] burst;
  bit lock;
  bit [3:0] cache;
  bit [2:0] prot;
  bit [3:0] qos;
} gw_tb_addr_beat_t;

class gw_tb_axi_monitor;
  virtual gw_tb_axi_if vif;
  virtual gw_tb_apb_if apb;
  gw_tb_sampler coverage;

  bit trace;
  int read_outstanding_max = 16;
  int write_outstanding_max = 8;
  int read_len_max = 32;
  int write_len_max = 64;

  bit previous_awvalid;
  bit previous_awready;
  gw_tb_addr_beat_t previous_aw;
  bit previous_arvalid;
  bit previous_arready;
  gw_tb_addr_beat_t previous_ar;
  bit previous_wvalid;
  bit previous_wready;
  bit [127:0] previous_wdata;
  bit [15:0] previous_wstrb;
  bit previous_wlast;

  int read_lengths[$];
  int read_beat;
  int write_lengths[$];
  int write_beat;
  int aw_accepted;
  int w_bursts_done;
  int b_done;
  int reads_outstanding;
  int writes_outstanding;
  int reads_outstanding_peak;
  int writes_outstanding_peak;

  longint ar_count;
  longint aw_count;
  longint last_new_ar;
  longint last_new_aw;
  longint last_w_beat;
  bit last_w_beat_was_last;
  longint r_beats;
  longint w_beats;

  function new(virtual gw_tb_axi_if axi, virtual gw_tb_apb_if apb_bus, gw_tb_sampler cov);
    vif = axi;
    apb = apb_bus;
    coverage = cov;
  endfunction

  function gw_tb_addr_beat_t aw_beat();
    return {vif.awid, vif.awaddr, vif.awlen, vif.awsize, vif.awburst, vif.awlock, vif.awcache,
            vif.awprot, vif.awqos};
  endfunction

  function gw_tb_addr_beat_t ar_beat();
    return {vif.arid, vif.araddr, vif.arlen, vif.arsize, vif.arburst, vif.arlock, vif.arcache,
            vif.arprot, vif.arqos};
  endfunction

  function bit quiet();
    return reads_outstanding == 0 && writes_outstanding == 0 && w_bursts_done == aw_accepted &&
        write_lengths.size() == 0 && write_beat == 0;
  endfunction

  function void reset();
    read_lengths.delete();
    write_lengths.delete();
    read_beat = 0;
    write_beat = 0;
    aw_accepted = 0;
    w_bursts_done = 0;
    b_done = 0;
    reads_outstanding = 0;
    writes_outstanding = 0;
    previous_awvalid = 0;
    previous_arvalid = 0;
    previous_wvalid = 0;
  endfunction

  function void check_address(string channel, gw_tb_addr_beat_t beat, int len_max);
    int beats = int'(beat.len) + 1;
    if (beat.id != 0) gw_tb_log::error($sformatf("%s id %0d is not 0", channel, beat.id));
    if (beat.size != 3'd4) gw_tb_log::error($sformatf("%s size %0d is not 16 bytes", channel, beat.size));
    if (beat.burst != 2'b01) gw_tb_log::error($sformatf("%s burst type %0d is not INCR", channel, beat.burst));
    if (beat.lock != 0 || beat.cache != 4'b0011 || beat.prot != 0 || beat.qos != 0)
      gw_tb_log::error($sformatf("%s lock %0d cache %0d prot %0d qos %0d", channel, beat.lock,
                                 beat.cache, beat.prot, beat.qos));
    if (beat.address[3:0] != 0)
      gw_tb_log::error($sformatf("%s address %08h not 16-byte aligned", channel, beat.address));
    if (beats > len_max)
      gw_tb_log::error($sformatf("%s burst of %0d beats at %08h", channel, beats, beat.address));
    if (int'(beat.address[11:0]) + 16 * beats > 4096)
      gw_tb_log::error($sformatf("%s burst at %08h of %0d beats crosses 4 KiB", channel,
                                 beat.address, beats));
  endfunction

  function void print_handshakes(longint cycle);
    if (vif.arvalid && vif.arready)
      $display("TRACE %0d AR %08h len %0d", cycle, vif.araddr, vif.arlen);
    if (vif.rvalid && vif.rready && vif.rlast) $display("TRACE %0d R last resp %0d", cycle, vif.rresp);
    if (vif.awvalid && vif.awready)
      $display("TRACE %0d AW %08h len %0d", cycle, vif.awaddr, vif.awlen);
    if (vif.wvalid && vif.wready)
      $display("TRACE %0d W strobe %04h last %0d", cycle, vif.wstrb, vif.wlast);
    if (vif.bvalid && vif.bready) $display("TRACE %0d B resp %0d", cycle, vif.bresp);
  endfunction

  function void step(longint cycle);
    bit ar_handshake = vif.arvalid && vif.arready;
    bit aw_handshake = vif.awvalid && vif.awready;
    bit w_handshake = vif.wvalid && vif.wready;
    bit r_handshake = vif.rvalid && vif.rready;
    bit b_handshake = vif.bvalid && vif.bready;

    // nothing is accepted from the first cycle of reset
    if (!vif.rst_n) begin
      if (apb.pready) gw_tb_log::error("pready high in reset");
      if (vif.rready) gw_tb_log::error("rready high in reset");
      if (vif.bready) gw_tb_log::error("bready high in reset");
      if (vif.awvalid) gw_tb_log::error("awvalid high in reset");
      if (vif.wvalid) gw_tb_log::error("wvalid high in reset");
      if (vif.arvalid) gw_tb_log::error("arvalid high in reset");
      reset();
      return;
    end

    // valid and payload held until ready
    if (previous_awvalid && !previous_awready) begin
      if (!vif.awvalid) gw_tb_log::error("awvalid dropped before awready");
      else if (aw_beat() != previous_aw) gw_tb_log::error("AW payload changed before awready");
    end
    if (previous_arvalid && !previous_arready) begin
      if (!vif.arvalid) gw_tb_log::error("arvalid dropped before arready");
      else if (ar_beat() != previous_ar) gw_tb_log::error("AR payload changed before arready");
    end
    if (previous_wvalid && !previous_wready) begin
      if (!vif.wvalid) gw_tb_log::error("wvalid dropped before wready");
      else if (vif.wdata != previous_wdata || vif.wstrb != previous_wstrb ||
               vif.wlast != previous_wlast)
        gw_tb_log::error("W payload changed before wready");
    end
    if (vif.arvalid && !(previous_arvalid && !previous_arready)) last_new_ar = cycle;
    if (vif.awvalid && !(previous_awvalid && !previous_awready)) begin
      last_new_aw = cycle;
      write_lengths.push_back(int'(vif.awlen) + 1);
    end

    if (trace) print_handshakes(cycle);

    // read bursts
    if (ar_handshake) begin
      check_address("AR", ar_beat(), read_len_max);
      read_lengths.push_back(int'(vif.arlen) + 1);
      reads_outstanding++;
      ar_count++;
      if (reads_outstanding > read_outstanding_max)
        gw_tb_log::error($sformatf("%0d read bursts outstanding", reads_outstanding));
      if (reads_outstanding > reads_outstanding_peak) reads_outstanding_peak = reads_outstanding;
      coverage.sample_read(vif.araddr, int'(vif.arlen) + 1, reads_outstanding);
    end
    if (r_handshake) begin
      r_beats++;
      if (read_lengths.size() == 0) gw_tb_log::error("R beat with no read outstanding");
      else begin
        read_beat++;
        if (vif.rlast != (read_beat == read_lengths[0]))
          gw_tb_log::error("rlast misplaced");
        if (read_beat == read_lengths[0]) begin
          coverage.sample_response(vif.rresp);
          void'(read_lengths.pop_front());
          read_beat = 0;
          reads_outstanding--;
        end
      end
    end

    // W bursts match AWs in order from the cycle each AWVALID rises, so data may come ahead of
    // its AW handshake but not ahead of its AWVALID
    if (aw_handshake) begin
      check_address("AW", aw_beat(), write_len_max);
      aw_accepted++;
      writes_outstanding++;
      aw_count++;
      if (writes_outstanding > write_outstanding_max)
        gw_tb_log::error($sformatf("%0d write bursts outstanding", writes_outstanding));
      if (writes_outstanding > writes_outstanding_peak)
        writes_outstanding_peak = writes_outstanding;
      coverage.sample_write(vif.awaddr, int'(vif.awlen) + 1, writes_outstanding);
    end
    if (vif.wvalid && write_lengths.size() == 0)
      gw_tb_log::error("wvalid high before the AWVALID of its burst");
    else if (vif.wvalid && w_bursts_done > aw_accepted)
      gw_tb_log::error($sformatf("W of burst %0d more than one ahead of %0d accepted AWs",
                                 w_bursts_done + 1, aw_accepted));
    if (w_handshake) begin
      w_beats++;
      last_w_beat = cycle;
      last_w_beat_was_last = vif.wlast;
      if (write_lengths.size() > 0) begin
        coverage.sample_strobe(vif.wstrb, write_beat, write_lengths[0]);
        write_beat++;
        if (vif.wlast != (write_beat == write_lengths[0]))
          gw_tb_log::error($sformatf("wlast %0d on beat %0d of %0d", vif.wlast, write_beat,
                                     write_lengths[0]));
        if (write_beat == write_lengths[0]) begin
          void'(write_lengths.pop_front());
          write_beat = 0;
          w_bursts_done++;
        end
      end
    end
    if (b_handshake) begin
      if (writes_outstanding == 0) gw_tb_log::error("B response with no write burst outstanding");
      else if (b_done >= w_bursts_done)
        gw_tb_log::error("B response before the last W beat of its burst");
      b_done++;
      coverage.sample_response(vif.bresp);
      writes_outstanding--;
    end

    previous_awvalid = vif.awvalid;
    previous_awready = vif.awready;
    previous_aw = aw_beat();
    previous_arvalid = vif.arvalid;
    previous_arready = vif.arready;
    previous_ar = ar_beat();
    previous_wvalid = vif.wvalid;
    previous_wready = vif.wready;
    previous_wdata = vif.wdata;
    previous_wstrb = vif.wstrb;
    previous_wlast = vif.wlast;
  endfunction
endclass
