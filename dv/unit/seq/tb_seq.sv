module tb_seq;
  import gw_pkg::*;
  import gw_seq_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  gw_desc_if desc ();
  gw_rd_req_if rd_req ();
  gw_wr_req_if wr_req ();
  gw_dma_ctl_if dma_ctl ();
  gw_fill_if fill_act ();
  gw_fill_if fill_wgt ();
  gw_fill_if fill_param ();
  gw_seg_if seg ();
  gw_beat_if beat ();
  gw_wgt_ctl_if wgt_ctl ();
  gw_post_ctl_if post_ctl ();

  gw_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .desc(desc.seq),
      .rd_req(rd_req.seq),
      .wr_req(wr_req.seq),
      .dma_ctl(dma_ctl.seq),
      .fill_act(fill_act.monitor),
      .fill_wgt(fill_wgt.monitor),
      .fill_param(fill_param.monitor),
      .seg(seg.seq),
      .beat(beat.monitor),
      .wgt_ctl(wgt_ctl.seq),
      .post_ctl(post_ctl.seq)
  );

  // test knobs
  int seed = 1;
  int test = 0;
  int rd_lat_min = 50;
  int rd_lat_max = 300;
  int seg_stall = 10;
  int rd_stall = 10;
  int wr_stall = 10;
  int errors = 0;
  int cycle = 0;
  int timeout = 2000000;

  // error injection
  typedef enum int {
    INJECT_NONE,
    INJECT_WEIGHT,
    INJECT_READ,
    INJECT_PARAM,
    INJECT_ABORT,
    INJECT_WRITE,
    INJECT_ABORT_LATE,
    INJECT_PARAM_LANE,
    INJECT_ABORT_MEET
  } inject_e;

  inject_e inject = INJECT_NONE;
  int inject_layer = 0;
  int inject_at = 0;
  inject_e inject2 = INJECT_NONE;
  int inject2_layer = 0;
  int inject2_at = 0;
  bit hold_last = 0;
  bit bad_unused = 0;
  bit expect_early = 0;
  bit expect_row_wise[int];
  bit expect_split = 0;
  int row_wise_reads = 0;
  int row_wise_early = 0;
  int chan_reads = 0;
  int chan_early = 0;
  int split_reads = 0;
  int expect_early_layer = -1;
  cause_e exp_cause[$];
  int flushes = 0;
  int exp_flushes = 1;
  bit meet_seen = 0;

  // descriptors
  desc_t descs[$];
  int next_push = 0;
  int records = 0;

  // expected segments
  typedef struct {
    int layer;
    int band_first;
    int group;
    int chan;
    int count;
    int oy;
    int block;
    int visit;
    bit first_pass;
    bit last_pass;
    bit chunk_first;
    bit pslot_end;
    bit slot_end;
    int pixel;
    int out_chans;
  } exp_seg_t;

  exp_seg_t expected[$];
  int expected_layers = 0;

  // output slots of the last pass by tag/group/first row, and the last slot of each layer
  int exp_slot_rows[string];
  int exp_requests[int];
  int got_requests[int];
  int last_slot_rows[int];
  int plan_slot_rows[int];
  bit sweep = 0;
  int blocks_expected = 0;
  int visits_expected = 0;
  int wgt_expected_base[int];
  int param_expected_base[int];

  // store models
  typedef struct {
    bit valid;
    int layer;
    int chan;
    int row;
    int word;
  } line_word_t;

  line_word_t act_store[ACT_WORDS];
  typedef struct {
    bit valid;
    int layer;
    int group;
    int row;
  } owner_t;
  owner_t obuf_owner[OBUF_BANK_WORDS];
  int written[string];

  function automatic void fail(string msg);
    errors++;
    if (errors < 20) $display("ERROR %0d: %s", cycle, msg);
  endfunction

  function automatic int ceil_div(int a, int b);
    return (a + b - 1) / b;
  endfunction

  function automatic int min2(int a, int b);
    return a < b ? a : b;
  endfunction

  function automatic desc_t make_desc(int layer, kernel_e kernel, int w, int h, int c, int co,
                                      bit s2, bit pool, bit [3:0] pad, bit dense);
    desc_t d;
    int k;
    int s;
    int hc;
    int wc;
    d = '0;
    d.layer = LAYER_W'(layer);
    d.tag = TAG_W'(16'h100 + layer);
    d.kernel = kernel;
    d.stride2 = s2;
    d.pool = pool;
    d.pad_top = pad[0];
    d.pad_bottom = pad[1];
    d.pad_left = pad[2];
    d.pad_right = pad[3];
    d.zx = 8'(layer * 3 + 1);
    d.in_width = MAP_W'(w);
    d.in_height = MAP_W'(h);
    d.in_channels = CH_W'(c);
    d.out_channels = CH_W'(kernel == KERNEL_DW3X3 ? c : co);
    k = (kernel == KERNEL_1X1) ? 1 : 3;
    s = s2 ? 2 : 1;
    hc = (h + pad[0] + pad[1] - k) / s + 1;
    wc = (w + pad[2] + pad[3] - k) / s + 1;
    d.conv_height = MAP_W'(hc);
    d.conv_width = MAP_W'(wc);
    d.out_height = MAP_W'(pool ? hc / 2 : hc);
    d.out_width = MAP_W'(pool ? wc / 2 : wc);
    d.in_base = 32'h0000_0000 + 32'(layer % 4) * 32'h2000_0000 + 32'h40 + 32'(layer * 7);
    d.out_base = d.in_base + 32'h1000_0000 + 32'h13;
    d.wgt_base = d.in_base + 32'h1800_0000;
    d.param_base = d.in_base + 32'h1c00_0000;
    if (dense) begin
      d.in_row_pitch  = 32'(w);
      d.in_ch_pitch   = 32'(w * h);
      d.out_row_pitch = 32'(d.out_width);
      d.out_ch_pitch  = 32'(d.out_width) * 32'(d.out_height);
    end else begin
      d.in_row_pitch  = 32'(w + 5);
      d.in_ch_pitch   = 32'((w + 5) * h + 3);
      d.out_row_pitch = 32'(d.out_width + 7);
      d.out_ch_pitch  = 32'((d.out_width + 7) * d.out_height + 1);
    end
    return d;
  endfunction

  // the same layer with a row-interleaved input whose channel pitch is the row length
  function automatic desc_t interleave_input(desc_t d, int row_extra);
    d.in_ch_pitch  = 32'(d.in_width);
    d.in_row_pitch = 32'(d.in_channels) * 32'(d.in_width) + 32'(row_extra);
    return d;
  endfunction

  // loop nest of a planned layer
  task automatic expect_layer(desc_t d, plan_t p);
    int ch;
    int cw;
    int groups;
    int ck;
    int nch;
    int bb;
    int slot_calc;
    int slot_first;
    int ramp;
    bit dw;
    dw = (d.kernel == KERNEL_DW3X3);
    ch = p.calc_height;
    cw = p.calc_width;
    groups = dw ? ceil_div(d.in_channels, 16) : d.out_channels / 16;
    ck = (d.kernel == KERNEL_1X1) ? 36 : (dw ? 16 : 4);
    nch = dw ? 1 : ceil_div(d.in_channels, ck);
    bb = dw ? 288 : 1152;
    ramp = 1;
    for (int b0 = 0; b0 < ch; b0 += p.band_rows) begin
      int rb;
      rb = min2(p.band_rows, ch - b0);
      for (int g = 0; g < groups; g++) begin
        int c_lo;
        int c_hi;
        c_lo = dw ? g * 16 : 0;
        c_hi = dw ? min2(d.in_channels, g * 16 + 16) : d.in_channels;
        param_expected_base[visits_expected] = d.param_base + g * 256;
        for (int c0 = c_lo; c0 < c_hi; c0 += (dw ? 16 : p.block_chans)) begin
          int kb;
          kb = min2(dw ? 16 : p.block_chans, c_hi - c0);
          for (int cc = c0; cc < c0 + kb; cc += ck) begin
            exp_seg_t e;
            slot_calc = 0;
            slot_first = 0;
            wgt_expected_base[blocks_expected] = d.wgt_base + (g * nch + ((cc - c_lo) / ck)) * bb;
            for (int r = 0; r < rb; r++) begin
              e.layer = d.layer;
              e.band_first = b0;
              e.group = g;
              e.chan = cc;
              e.count = min2(ck, c0 + kb - cc);
              e.oy = b0 + r;
              e.block = blocks_expected;
              e.visit = visits_expected;
              e.first_pass = dw || cc == 0;
              e.last_pass = dw || cc + ck >= d.in_channels;
              e.chunk_first = (r == 0);
              e.pslot_end = e.last_pass && r == rb - 1;
              // slots of a layer start at one output row and double up to the planned size
              if (e.last_pass && r == slot_first + slot_calc) begin
                int out_rows;
                int chans;
                slot_first = r;
                slot_calc = min2(ramp, p.slot_rows) * (d.pool ? 2 : 1);
                ramp = min2(ramp * 2, p.slot_rows);
                out_rows = min2(slot_calc, rb - r) / (d.pool ? 2 : 1);
                chans = dw ? min2(16, d.in_channels - g * 16) : 16;
                exp_slot_rows[$sformatf("%0d/%0d/%0d", d.tag, g, (b0 + r) / (d.pool ? 2 : 1))] =
                    out_rows;
                exp_requests[d.tag] = (exp_requests.exists(d.tag) ? exp_requests[d.tag] : 0) +
                    ((d.out_ch_pitch == d.out_width && chans > 1) ? out_rows : chans);
                last_slot_rows[d.tag] = out_rows;
              end
              e.slot_end = e.last_pass && (r == slot_first + slot_calc - 1 || r == rb - 1);
              e.pixel = (r * cw) % ACC_PIXELS;
              e.out_chans = dw ? min2(16, d.in_channels - g * 16) : 16;
              expected.push_back(e);
            end
            blocks_expected++;
          end
        end
        visits_expected++;
      end
    end
  endtask

  // plan rules
  task automatic check_plan(desc_t d, plan_t p);
    int s;
    int rows;
    int tile;
    int ck;
    bit dw;
    dw = (d.kernel == KERNEL_DW3X3);
    s = d.stride2 ? 2 : 1;
    ck = (d.kernel == KERNEL_1X1) ? 36 : (dw ? 16 : 4);
    rows = (d.kernel == KERNEL_1X1) ? p.band_rows : min2(d.in_height, s * (p.band_rows - 1) + 3);
    tile = (dw ? 16 : p.block_chans) * rows * p.line_words;
    if (p.band_rows == 0) fail("plan: no band rows");
    if (!dw && p.band_rows * p.calc_width > ACC_PIXELS) fail("plan: band exceeds accumulators");
    if (tile > TILE_WORDS_MAX) fail($sformatf("plan: tile %0d words", tile));
    if (p.tile_words < tile) fail("plan: tile words short");
    if (p.chan_stride != rows * p.line_words) fail("plan: channel stride");
    if (d.pool && p.band_rows[0]) fail("plan: odd band with pooling");
    if (!dw && p.block_chans != d.in_channels && p.block_chans % ck != 0)
      fail("plan: block not a chunk multiple");
    if (p.slot_rows == 0 || p.slot_rows * p.out_words > OBUF_BANK_WORDS / 2)
      fail("plan: slot size");
    if (p.run_rows == 0) fail("plan: run rows");

    // a 1x1 layer of one group whose channels cut the band short takes channel blocks
    if (d.kernel == KERNEL_1X1 && !d.pool && d.out_channels == 16 && d.in_channels > 36) begin
      int all_rows;
      all_rows = min2(TILE_WORDS_MAX / (d.in_channels * p.line_words), p.calc_height);
      if (all_rows < p.calc_height && (all_rows + 1) * p.calc_width <= ACC_PIXELS) begin
        if (p.block_chans == d.in_channels) fail("plan: narrow 1x1 band without channel blocks");
        if (p.band_rows < all_rows) fail("plan: channel blocks give a shorter band");
      end
    end

    // slot rows: capped at half a bank, the band and 1,024 bytes per channel, then evened
    begin
      int out_rows;
      int cap;
      int slots;
      int even;
      out_rows = d.pool ? p.band_rows / 2 : p.band_rows;
      cap = min2((OBUF_BANK_WORDS / 2) / p.out_words, ceil_div(1024, d.out_width));
      cap = min2(min2(cap, out_rows), 63);
      slots = ceil_div(out_rows, cap);
      even = ceil_div(out_rows, slots);
      if (p.slot_rows != even)
        fail($sformatf("plan: slot rows %0d, expected %0d", p.slot_rows, even));
      if (p.slot_words != even * p.out_words)
        fail($sformatf("plan: slot words %0d, expected %0d", p.slot_words, even * p.out_words));
      if (p.slot_pitch != even * d.out_row_pitch) fail("plan: slot pitch");
      plan_slot_rows[d.tag] = even;
    end
    $display("plan layer %0d: R %0d K %0d tile %0d slot %0d run %0d", d.layer, p.band_rows,
             p.block_chans, p.tile_words, p.slot_rows, p.run_rows);
  endtask

  // descriptor queue
  assign desc.desc_valid = (next_push < descs.size()) && rst_n &&
      !(hold_last && next_push == descs.size() - 1 &&
      (records < descs.size() - 1 || desc.draining));
  assign desc.desc = (next_push < descs.size()) ? descs[next_push] : '0;
  logic abort_pulse = 1'b0;
  logic abort_meet;

  // abort in the very cycle in which the layer's OK record is released
  assign abort_meet = inject == INJECT_ABORT_MEET && !meet_seen && u_seq.u_track.send_ok
      && u_seq.u_track.head == LAYER_W'(inject_layer);
  assign desc.abort_req = abort_pulse || abort_meet;

  always @(posedge clk) begin
    if (abort_meet) meet_seen <= 1'b1;
  end

  always @(posedge clk) begin
    abort_pulse <= (inject == INJECT_ABORT && cycle == inject_at)
        || (inject == INJECT_ABORT_LATE && desc.done_valid && records == descs.size() - 1);
  end
  assign desc.cycle = 32'(cycle);

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (desc.desc_valid && desc.desc_ready) begin
      next_push <= next_push + 1;
    end
  end

  // plans appear in the planner; expected segments follow them in order
  logic [PLANS-1:0] planned_q = '0;

  always @(posedge clk) begin
    planned_q <= u_seq.planned;
    for (int i = 0; i < PLANS; i++) begin
      if (u_seq.planned[i] && !planned_q[i]) begin
        desc_t d;
        d = descs[find_desc(u_seq.plans[i].layer, 0)];
        check_plan(d, u_seq.plans[i]);
        expect_layer(d, u_seq.plans[i]);
        expected_layers++;
      end
    end
  end

  // read DMA model
  typedef struct {
    rd_req_t req;
    int start;
  } rd_entry_t;

  rd_entry_t rd_queue[$];
  int rd_word;
  int rd_credit = 0;
  int port_stall = 10;

  // bytes of a fill word that the port has to move
  function automatic int word_bytes(rd_req_t q, int index);
    int words_per_row;
    int word;
    words_per_row = ceil_div(q.row_bytes, 32);
    word = index % words_per_row;
    return (word == words_per_row - 1) ? q.row_bytes - 32 * word : 32;
  endfunction
  int rd_last_start;

  assign dma_ctl.rd_idle = (rd_queue.size() == 0);
  assign dma_ctl.wr_idle = (done_due.size() == 0);

  // inject read errors on data words, the second injection after the first
  int act_words_seen[int];
  logic err_pulse = 1'b0;
  logic [LAYER_W-1:0] err_pulse_layer;
  logic [ADDR_W-1:0] err_pulse_addr;
  logic err_pulse_write = 1'b0;
  logic [LAYER_W-1:0] err_write_layer;
  logic [ADDR_W-1:0] err_write_addr;
  assign dma_ctl.err_valid = err_pulse || err_pulse_write;
  assign dma_ctl.err_write = err_pulse_write;
  assign dma_ctl.err_layer = err_pulse_write ? err_write_layer : err_pulse_layer;
  assign dma_ctl.err_resp  = RESP_SLVERR;
  assign dma_ctl.err_addr  = err_pulse_write ? err_write_addr : err_pulse_addr;

  // hold the read port on the reader's first line until its first producer's slot is reused
  // and the watermark has moved on to the next producer
  bit hold_reads = 0;
  bit holding = 0;
  bit held_once = 0;
  bit reuse_seen = 0;
  int hold_since = 0;

  always @(posedge clk) begin
    if (hold_reads && !held_once && rd_req.valid && rd_req.req.client == CLIENT_ACT &&
        rd_req.req.layer == 2) begin
      holding = 1;
      held_once = 1;
      hold_since = cycle;
    end
    if (holding && ((u_seq.planned[0] && u_seq.plans[0].layer == 4 && u_seq.wm_layer != 0) ||
                    cycle - hold_since > 40000)) begin
      reuse_seen = u_seq.plans[0].layer == 4 && u_seq.wm_layer != 0 && u_seq.u_act.gate_on &&
          u_seq.u_act.gate_plan == 0;
      holding = 0;
    end
  end

  always @(posedge clk) begin
    rd_req.ready <= ($urandom_range(99) >= rd_stall) && !holding;
    fill_act.valid <= 1'b0;
    fill_wgt.valid <= 1'b0;
    fill_param.valid <= 1'b0;
    fill_act.ready <= 1'b1;
    fill_wgt.ready <= 1'b1;
    fill_param.ready <= 1'b1;
    if (rd_req.valid && rd_req.ready) begin
      rd_entry_t e;
      int lat;
      check_read_order(find_desc(rd_req.req.layer, 0), rd_req.req);
      if (rd_req.req.client == CLIENT_ACT) check_act_shape(find_desc(rd_req.req.layer, 0), rd_req.req);
      lat = $urandom_range(rd_lat_max, rd_lat_min);
      e.req = rd_req.req;
      e.start = (cycle + lat > rd_last_start) ? cycle + lat : rd_last_start;
      rd_last_start = e.start;
      rd_queue.push_back(e);
    end
    err_pulse <= 1'b0;
    while (rd_queue.size() != 0 && dma_ctl.squash[rd_queue[0].req.layer] && rd_word == 0) begin
      void'(rd_queue.pop_front());
    end
    if (rd_queue.size() != 0 && cycle >= rd_queue[0].start && rd_credit < 64 && $urandom_range(
            99
        ) >= port_stall) begin
      rd_credit = rd_credit + 16;
    end
    if (rd_queue.size() != 0 && cycle >= rd_queue[0].start && rd_credit >= word_bytes(
            rd_queue[0].req, rd_word
        )) begin
      rd_req_t q;
      int words_per_row;
      int total;
      int row;
      int word;
      q = rd_queue[0].req;
      words_per_row = ceil_div(q.row_bytes, 32);
      total = words_per_row * q.rows;
      row = rd_word / words_per_row;
      word = rd_word % words_per_row;
      rd_credit = rd_credit - word_bytes(q, rd_word);
      case (q.client)
        CLIENT_ACT: begin
          int addr;
          int off;
          int c;
          int y;
          desc_t d;
          d = descs[find_desc(q.layer, q.base)];
          off = q.base + row * q.pitch - d.in_base;
          addr = (q.dest + row * q.store_step + word) % ACT_WORDS;
          if (!element_of(off, d.in_ch_pitch, d.in_row_pitch, c, y))
            fail("act read not at a row start");
          act_store[addr].valid = 1'b1;
          act_store[addr].layer = q.layer;
          act_store[addr].chan = c;
          act_store[addr].row = y;
          act_store[addr].word = word;
          if (q.row_bytes != d.in_width) fail("act row bytes");
          fill_act.valid <= 1'b1;
          act_words_seen[q.layer] = act_words_seen.exists(q.layer) ? act_words_seen[q.layer] + 1 :
              1;
          if ((inject == INJECT_READ && q.layer == inject_layer && act_words_seen[q.layer] == inject_at)
              || (inject2 == INJECT_READ && q.layer == inject2_layer &&
              act_words_seen[q.layer] == inject2_at)) begin
            err_pulse <= 1'b1;
            err_pulse_layer <= q.layer;
            err_pulse_addr <= q.base + row * q.pitch;
          end
          fill_act.line_end <= (word == words_per_row - 1);
          fill_act.req_end <= (rd_word == total - 1);
          fill_act.layer <= q.layer;
          fill_act.addr <= STORE_AW'(addr);
        end
        CLIENT_WGT: begin
          fill_wgt.valid <= 1'b1;
          fill_wgt.line_end <= (rd_word == total - 1);
          fill_wgt.req_end <= (rd_word == total - 1);
          fill_wgt.layer <= q.layer;
        end
        default: begin
          fill_param.valid <= 1'b1;
          fill_param.line_end <= (rd_word == total - 1);
          fill_param.req_end <= (rd_word == total - 1);
          fill_param.layer <= q.layer;
        end
      endcase
      if (rd_word == total - 1) begin
        rd_word <= 0;
        void'(rd_queue.pop_front());
      end else begin
        rd_word <= rd_word + 1;
      end
    end
  end

  // descriptor of a request, by layer number among the pushed ones
  function automatic int find_desc(logic [LAYER_W-1:0] layer, logic [ADDR_W-1:0] base);
    int found;
    found = -1;
    for (int i = 0; i < next_push; i++) begin
      if (descs[i].layer == layer) found = i;
    end
    if (found < 0) begin
      fail("request for an unknown layer");
      found = 0;
    end
    return found;
  endfunction

  // weight model: blocks load in fill order, two ahead of the array
  int wgt_requests = 0;
  int wgt_filled = 0;
  int wgt_loaded = 0;
  int blocks_started = 0;
  int wgt_base_seen[int];
  int wgt_layer_seen[int];
  bit wgt_bad_done = 0;
  bit param_bad_done = 0;

  always @(posedge clk) begin
    wgt_ctl.block_loaded <= 1'b0;
    wgt_ctl.block_bad <= 1'b0;
    if (rd_req.valid && rd_req.ready && rd_req.req.client == CLIENT_WGT) begin
      wgt_base_seen[wgt_requests]  = rd_req.req.base;
      wgt_layer_seen[wgt_requests] = rd_req.req.layer;
      wgt_requests++;
    end
    if (fill_wgt.valid && fill_wgt.req_end) begin
      wgt_filled++;
    end
    if (beat.valid && beat.tag.chunk_first) begin
      blocks_started++;
    end
    if (wgt_loaded < wgt_filled && (wgt_loaded < 2 || blocks_started >= wgt_loaded)) begin
      wgt_ctl.block_loaded <= 1'b1;
      wgt_ctl.block_layer  <= LAYER_W'(wgt_layer_seen[wgt_loaded]);
      if (inject == INJECT_WEIGHT && wgt_layer_seen[wgt_loaded] == inject_layer && !wgt_bad_done) begin
        wgt_ctl.block_bad <= 1'b1;
        wgt_bad_done = 1;
      end
      wgt_loaded++;
    end
  end

  // parameter model
  int param_requests = 0;
  int param_loaded = 0;
  int param_base_seen[int];
  int unused_marked = 0;

  always @(posedge clk) begin
    post_ctl.pslot_loaded <= 1'b0;
    post_ctl.pslot_bad <= '0;
    if (rd_req.valid && rd_req.ready && rd_req.req.client == CLIENT_PARAM) begin
      param_base_seen[param_requests] = rd_req.req.base;
      if (rd_req.req.dest != STORE_AW'((param_requests % 8) * 8)) fail("param slot");
      param_requests++;
    end
    if (fill_param.valid && fill_param.req_end) begin
      desc_t d;
      int group;
      int used;
      logic [LANES-1:0] bad;
      d = descs[find_desc(fill_param.layer, 0)];
      group = (param_base_seen[param_loaded] - d.param_base) / PARAM_GROUP_BYTES;
      used = (d.kernel == KERNEL_DW3X3) ? min2(16, d.in_channels - group * 16) : 16;
      bad = '0;
      post_ctl.pslot_loaded <= 1'b1;
      post_ctl.pslot_layer  <= fill_param.layer;
      if (inject == INJECT_PARAM && fill_param.layer == inject_layer && !param_bad_done) begin
        bad = 16'h8000;
        param_bad_done = 1;
      end

      // malformed records past C in a partial depthwise group must be ignored
      if (bad_unused && used < 16) begin
        for (int l = used; l < 16; l++) bad[l] = 1'b1;
        unused_marked++;
      end

      // the highest real channel of a partial group is checked
      if (inject == INJECT_PARAM_LANE && fill_param.layer == inject_layer && used < 16 &&
          !param_bad_done) begin
        bad[used-1] = 1'b1;
        param_bad_done = 1;
      end
      post_ctl.pslot_bad <= bad;
      param_loaded++;
    end
  end

  // act_buf and post model: beats of accepted segments, then done pulses
  typedef struct {
    seg_t seg;
    exp_seg_t e;
  } run_seg_t;

  run_seg_t beat_queue[$];
  int beat_col = 0;
  int post_row_due[$];
  int post_pslot_due[$];
  int seg_done_due[$];

  function automatic void check_lines(seg_t s, exp_seg_t e, string when);
    desc_t d;
    int lw;
    int ky_count;
    d = descs[find_desc(s.tag.layer, 0)];
    lw = ceil_div(d.in_width, 32);
    ky_count = (s.kernel == KERNEL_1X1) ? 1 : 3;
    for (int ky = 0; ky < ky_count; ky++) begin
      int y;
      y = (s.kernel == KERNEL_1X1) ? e.oy * (d.stride2 ? 2 : 1) :
          e.oy * (d.stride2 ? 2 : 1) - d.pad_top + ky;
      if (s.kernel != KERNEL_1X1 && s.row_pad[ky] != (y < 0 || y >= d.in_height)) begin
        fail($sformatf("%s row pad ky %0d oy %0d", when, ky, e.oy));
      end
      if (y >= 0 && y < d.in_height) begin
        for (int i = 0; i < e.count; i++) begin
          for (int w = 0; w < lw; w++) begin
            int a;
            line_word_t lwd;
            a   = (s.row_addr[ky] + i * s.chan_stride + w) % ACT_WORDS;
            lwd = act_store[a];
            if (!lwd.valid || lwd.layer != s.tag.layer || lwd.chan != e.chan + i ||
                lwd.row != y || lwd.word != w) begin
              fail($sformatf(
                   "%s line layer %0d chan %0d row %0d word %0d at %0d holds %0d/%0d/%0d/%0d/%0d",
                   when,
                   s.tag.layer,
                   e.chan + i,
                   y,
                   w,
                   a,
                   lwd.valid,
                   lwd.layer,
                   lwd.chan,
                   lwd.row,
                   lwd.word
                   ));
            end
          end
        end
      end
    end
  endfunction

  always @(posedge clk) begin
    seg.ready <= rst_n && (beat_queue.size() < 4) && ($urandom_range(99) >= seg_stall);
    beat.valid <= 1'b0;
    seg.done <= 1'b0;
    post_ctl.row_done <= 1'b0;
    post_ctl.pslot_released <= 1'b0;
    post_ctl.sat_valid <= 1'b0;

    if (seg.valid && seg.ready) begin
      run_seg_t rs;
      exp_seg_t e;
      desc_t d;
      if (expected.size() == 0) begin
        fail("segment not expected");
      end else begin
        e = expected.pop_front();
        d = descs[find_desc(seg.seg.tag.layer, 0)];
        if (seg.seg.tag.layer != LAYER_W'(e.layer)) fail("segment layer");
        if (seg.seg.kernel != d.kernel || seg.seg.stride2 != d.stride2) fail("segment mode");
        if (seg.seg.chan_count != CHUNK_CH_W'(e.count)) fail("chan count");
        if (seg.seg.in_width != d.in_width || seg.seg.pad_left != d.pad_left) fail("in width");
        if (seg.seg.out_width != (d.pool ? d.out_width * 2 : d.conv_width)) fail("out width");
        if (seg.seg.tag.dw != (d.kernel == KERNEL_DW3X3) || seg.seg.tag.zx != d.zx)
          fail("tag mode");
        if (seg.seg.tag.wset != e.block[0]) fail("wset");
        if (seg.seg.tag.chunk_first != e.chunk_first) fail("chunk first");
        if (seg.seg.tag.first_pass != e.first_pass || seg.seg.tag.last_pass != e.last_pass)
          fail($sformatf("passes oy %0d chan %0d", e.oy, e.chan));
        if (seg.seg.tag.pixel != PIX_W'(e.pixel)) fail("pixel");
        if (seg.seg.tag.pslot != PSLOT_W'(e.visit)) fail("pslot");
        if (seg.seg.tag.pslot_end != e.pslot_end) fail("pslot end");
        if (seg.seg.tag.slot_end != e.slot_end) fail($sformatf("slot end oy %0d", e.oy));
        if (seg.seg.tag.out_chans != OUT_CH_W'(e.out_chans)) fail("out chans");
        if (seg.seg.tag.pool != d.pool) fail("pool");
        if (seg.seg.tag.pool_row_odd != (d.pool && e.oy[0])) fail("pool row odd");
        if (e.block >= wgt_loaded) fail("block not loaded");
        if (wgt_base_seen[e.block] != wgt_expected_base[e.block]) fail("weight block address");
        if (e.last_pass) begin
          if (e.visit >= param_loaded) fail("parameters not loaded");
          if (param_base_seen[e.visit] != param_expected_base[e.visit]) fail("param address");
          if (!d.pool || e.oy[0]) begin
            obuf_owner[seg.seg.tag.out_addr] = '{1'b1, e.layer, e.group, d.pool ? e.oy / 2 : e.oy};
          end
        end
        check_lines(seg.seg, e, "accept");
        rs.seg = seg.seg;
        rs.e   = e;
        beat_queue.push_back(rs);
      end
    end

    if (beat_queue.size() != 0) begin
      seg_t s;
      s = beat_queue[0].seg;
      beat.valid <= 1'b1;
      beat.tag <= s.tag;
      beat.tag.pixel <= s.tag.pixel + PIX_W'(beat_col);
      beat.tag.out_col <= MAP_W'(beat_col);
      beat.tag.chunk_first <= s.tag.chunk_first && beat_col == 0;
      if (beat_col == int'(s.out_width) - 1) begin
        check_lines(s, beat_queue[0].e, "done");
        void'(beat_queue.pop_front());
        beat_col <= 0;
        seg_done_due.push_back(cycle + 2);
        if (s.tag.last_pass && (!s.tag.pool || s.tag.pool_row_odd)) post_row_due.push_back(cycle + 20);
        if (s.tag.pslot_end) post_pslot_due.push_back(cycle + 20);
      end else begin
        beat_col <= beat_col + 1;
      end
    end

    if (seg_done_due.size() != 0 && cycle >= seg_done_due[0]) begin
      seg.done <= 1'b1;
      void'(seg_done_due.pop_front());
    end
    if (post_row_due.size() != 0 && cycle >= post_row_due[0]) begin
      post_ctl.row_done <= 1'b1;
      void'(post_row_due.pop_front());
    end
    if (post_pslot_due.size() != 0 && cycle >= post_pslot_due[0]) begin
      post_ctl.pslot_released <= 1'b1;
      void'(post_pslot_due.pop_front());
    end
  end

  // write DMA model
  string wr_rows[$];
  int wr_layer_due[$];
  int wr_addr_due[$];
  int wr_count[int];
  int acked[string];

  function automatic bit overlap(longint a_lo, longint a_hi, longint b_lo, longint b_hi);
    return a_lo <= b_hi && b_lo <= a_hi;
  endfunction

  function automatic longint out_hi(desc_t d);
    return longint'(d.out_base) + longint'(d.out_channels - 1) * d.out_ch_pitch +
        longint'(d.out_height - 1) * d.out_row_pitch + d.out_width - 1;
  endfunction

  // a write never lands on the output of an earlier layer still in flight
  function automatic void check_write_order(int index, wr_req_t q);
    longint lo;
    longint hi;
    lo = q.base;
    hi = longint'(q.base) + longint'(q.rows - 1) * q.pitch + q.row_bytes - 1;
    for (int i = records; i < index; i++) begin
      if (overlap(lo, hi, descs[i].out_base, out_hi(descs[i]))) begin
        fail($sformatf("layer %0d writes over layer %0d output before it completed", index, i));
      end
    end
  endfunction

  // channel and row of a row start in a planar or row-interleaved tensor
  function automatic bit element_of(longint off, longint chp, longint rp, output int c,
                                    output int y);
    if (chp >= rp && chp != 0) begin
      c = int'(off / chp);
      y = (rp == 0) ? 0 : int'((off % chp) / rp);
      return (rp == 0) ? (off % chp == 0) : ((off % chp) % rp == 0);
    end
    y = (rp == 0) ? 0 : int'(off / rp);
    c = (chp == 0) ? 0 : int'((rp == 0 ? off : off % rp) / chp);
    return (chp == 0) ? ((rp == 0 ? off : off % rp) == 0) : ((rp == 0 ? off : off % rp) % chp == 0);
  endfunction

  // channel offset d (consumer channel c is producer channel c + d) when the slice rule applies
  function automatic bit slice_match(desc_t d, desc_t p, output int offset);
    longint diff;
    longint chp;
    longint rp;
    longint w;
    int low;
    int high;
    offset = 0;
    chp = d.in_ch_pitch;
    rp = d.in_row_pitch;
    w = d.in_width;
    if (d.in_width != p.out_width || d.in_height != p.out_height || d.in_row_pitch !=
        p.out_row_pitch || d.in_ch_pitch != p.out_ch_pitch) begin
      return 0;
    end
    diff = longint'(d.in_base) - longint'(p.out_base);
    if (diff != 0) begin
      if (chp == 0 || diff % chp != 0) return 0;
      offset = int'(diff / chp);
    end
    if (offset % LANES != 0 || offset >= 1024 || offset <= -1024) return 0;
    if (offset >= 0 && offset + d.in_channels <= p.out_channels) return 1;
    low = (offset < 0) ? offset : 0;
    high = (offset + d.in_channels > p.out_channels) ? offset + d.in_channels : p.out_channels;
    return (rp >= w && chp >= (d.in_height - 1) * rp + w)
        || (chp >= w && rp >= longint'(high - low - 1) * chp + w);
  endfunction

  // with the channel pitch equal to the row length a tile is read one input row at a time,
  // as one request for all its channels or pieces of at most 2^ROWS_W - 1 of them
  function automatic void check_act_shape(int index, rd_req_t q);
    desc_t d;
    plan_t p;
    int c;
    int y;
    int block;
    int first;
    int count;
    int lw;
    d = descs[index];
    p = u_seq.plans[q.layer[PLAN_W-1:0]];
    lw = ceil_div(d.in_width, 32);
    if (!element_of(longint'(q.base) - longint'(d.in_base), d.in_ch_pitch, d.in_row_pitch, c, y))
      begin
      fail("act read not at a row start");
      return;
    end
    block = (d.kernel == KERNEL_DW3X3) ? 16 : p.block_chans;
    first = (c / block) * block;
    count = min2(block, d.in_channels - first);
    if (q.rows > 1 && q.pitch == d.in_ch_pitch && d.in_ch_pitch == d.in_width) begin
      row_wise_reads++;
      if (q.store_step != p.chan_stride) fail("row-wise read store step");
      if (c + q.rows > first + count) fail("row-wise read past its tile");
      if (count < 2 ** ROWS_W && (c != first || q.rows != count))
        fail($sformatf("row-wise read of channels %0d+%0d, tile %0d+%0d", c, q.rows, first, count));
      if (count >= 2 ** ROWS_W) split_reads++;
    end else begin
      chan_reads++;
      if (q.store_step != lw) fail("channel read store step");
      if (expect_row_wise.exists(index) && expect_row_wise[index] && count > 1)
        fail($sformatf("layer %0d read channel %0d row %0d alone", index, c, y));
    end
  endfunction

  // a read of an earlier layer output waits for its rows, or for its completion
  int early_reads = 0;
  int early_by[int];

  function automatic void check_read_order(int index, rd_req_t q);
    desc_t  d;
    longint lo;
    longint hi;
    d  = descs[index];
    lo = q.base;
    hi = longint'(q.base) + longint'(q.rows - 1) * q.pitch + q.row_bytes - 1;
    for (int i = records; i < index; i++) begin
      desc_t p;
      int offset;
      p = descs[i];
      if (overlap(lo, hi, p.out_base, out_hi(p))) begin
        if (q.client == CLIENT_ACT && slice_match(d, p, offset)) begin
          bit counted;
          counted = 0;
          // rows of a request are lines of one channel, or one line of each channel
          for (int r = 0; r < q.rows; r++) begin
            int c;
            int y;
            if (!element_of(longint'(q.base) + longint'(r) * q.pitch - longint'(d.in_base),
                            d.in_ch_pitch, d.in_row_pitch, c, y)) begin
              fail("read not at a row start");
            end
            if (c + offset >= 0 && c + offset < p.out_channels) begin
              string key;
              if (!counted) begin
                early_reads++;
                early_by[index] = early_by.exists(index) ? early_by[index] + 1 : 1;
                if (q.rows > 1 && q.pitch == d.in_ch_pitch) row_wise_early++;
                else chan_early++;
                counted = 1;
              end
              key = $sformatf("%0d/%0d/%0d", p.tag, c + offset, y);
              if (!acked.exists(key))
                fail($sformatf("layer %0d reads %s before its write", index, key));
            end
          end
        end else begin
          fail($sformatf("layer %0d reads layer %0d output before it completed", index, i));
        end
      end
    end
  endfunction

  int src_due[$];
  int done_due[$];
  int wr_busy_until = 0;

  always @(posedge clk) begin
    wr_req.ready <= rst_n && ($urandom_range(99) >= wr_stall);
    wr_req.src_done <= 1'b0;
    wr_req.done <= 1'b0;
    wr_req.done_err <= 1'b0;
    err_pulse_write <= 1'b0;
    if (wr_req.valid && wr_req.ready) begin
      wr_req_t q;
      desc_t d;
      int off;
      int chan;
      int row0;
      int ow;
      int words;
      int lat;
      bit across;
      q = wr_req.req;
      d = descs[find_desc(q.layer, 0)];
      off = q.base - d.out_base;
      ow = ceil_div(d.out_width, 32);
      across = wr_req.across;
      if (!element_of(off, d.out_ch_pitch, d.out_row_pitch, chan, row0))
        fail("write not at a row start");
      if (q.row_bytes != d.out_width || q.pitch != (across ? d.out_ch_pitch : d.out_row_pitch))
        fail("write shape");
      if (across && d.out_ch_pitch != d.out_width) fail("write across channels that are apart");
      if (q.src[OBUF_AW-1:OBUF_LAW] != (chan % 16)) fail("write bank");

      // channel mode writes whole slots, row mode one row of every channel of the slot
      begin
        int chans;
        string key;
        chans = (d.kernel == KERNEL_DW3X3) ? min2(16, d.in_channels - chan / 16 * 16) : 16;
        key = $sformatf("%0d/%0d/%0d", d.tag, chan / 16, row0);
        if (d.out_ch_pitch == d.out_width && chans > 1) begin
          if (!across || q.rows != chans || chan % 16 != 0)
            fail($sformatf("row mode request chan %0d row %0d rows %0d", chan, row0, q.rows));
        end else if (across || !exp_slot_rows.exists(key) || q.rows != exp_slot_rows[key]) begin
          fail($sformatf("channel mode request chan %0d row %0d rows %0d is not a whole slot", chan,
                         row0, q.rows));
        end
        got_requests[d.tag] = got_requests.exists(d.tag) ? got_requests[d.tag] + 1 : 1;
      end
      for (int i = 0; i < q.rows; i++) begin
        int local_word;
        int chan_i;
        int row_i;
        string key;
        owner_t o;
        chan_i = across ? chan + i : chan;
        row_i = across ? row0 : row0 + i;
        local_word = (q.src[OBUF_LAW-1:0] + (across ? 0 : i * ow)) % OBUF_BANK_WORDS;
        o = obuf_owner[local_word];
        if (!o.valid || o.layer != q.layer || o.group != chan_i / 16 || o.row != row_i) begin
          fail($sformatf(
               "write layer %0d chan %0d row %0d from word %0d owned by %0d/%0d/%0d",
               q.layer,
               chan_i,
               row_i,
               local_word,
               o.layer,
               o.group,
               o.row
               ));
        end
        key = $sformatf("%0d/%0d/%0d", d.tag, chan_i, row_i);
        if (written.exists(key)) fail($sformatf("row written twice %s", key));
        written[key] = 1;
        wr_rows.push_back(key);
      end
      wr_rows.push_back("");
      wr_count[q.layer] = wr_count.exists(q.layer) ? wr_count[q.layer] + 1 : 1;
      wr_layer_due.push_back(
          (inject2 == INJECT_WRITE && q.layer == inject2_layer &&
                              wr_count[q.layer] == inject2_at) ? q.layer : -1);
      wr_addr_due.push_back(q.base);
      check_write_order(find_desc(q.layer, 0), q);
      words = ceil_div(q.rows * q.row_bytes * 10, 16 * (10 - port_stall / 10));
      wr_busy_until = ((wr_busy_until > cycle) ? wr_busy_until : cycle) + words;
      lat = $urandom_range(rd_lat_max, rd_lat_min);
      src_due.push_back(wr_busy_until);
      done_due.push_back(wr_busy_until + lat);
    end
    if (src_due.size() != 0 && cycle >= src_due[0]) begin
      wr_req.src_done <= 1'b1;
      void'(src_due.pop_front());
    end
    if (done_due.size() != 0 && cycle >= done_due[0]) begin
      while (wr_rows.size() != 0 && wr_rows[0] != "") begin
        acked[wr_rows.pop_front()] = 1;
      end
      void'(wr_rows.pop_front());
      wr_req.done <= 1'b1;
      if (wr_layer_due[0] >= 0) begin
        wr_req.done_err <= 1'b1;
        err_pulse_write <= 1'b1;
        err_write_layer <= LAYER_W'(wr_layer_due[0]);
        err_write_addr  <= wr_addr_due[0];
      end
      void'(wr_layer_due.pop_front());
      void'(wr_addr_due.pop_front());
      void'(done_due.pop_front());
    end
  end

  // a flush restarts block, group and slot counting
  always @(posedge clk) begin
    if (rst_n && seg.flush) begin
      if (!wgt_ctl.flush || !post_ctl.flush) fail("flushes not together");
      if (beat_queue.size() != 0 || rd_queue.size() != 0) fail("flush before the drain ended");
      flushes++;
      expected.delete();
      blocks_expected = 0;
      visits_expected = 0;
      wgt_requests = 0;
      wgt_filled = 0;
      wgt_loaded = 0;
      blocks_started = 0;
      param_requests = 0;
      param_loaded = 0;
      wgt_expected_base.delete();
      param_expected_base.delete();
      foreach (act_store[i]) act_store[i].valid = 1'b0;
    end
  end

  // records
  int last_beat_prev = 0;

  always @(posedge clk) begin
    if (desc.done_valid) begin
      desc_t d;
      d = descs[records];
      if (desc.done.layer != d.layer) fail("record order");
      if (desc.done.cause != exp_cause[records])
        fail($sformatf(
             "record %0d cause %0d, expected %0d", records, desc.done.cause, exp_cause[records]));
      if (desc.done.cause == CAUSE_SLVERR && desc.done.err_addr == 0) fail("no error address");
      if (!u_seq.desc.draining && desc.done.cause != CAUSE_OK) fail("error record without drain");
      $display("record layer %0d: active %0d busy %0d util %0.3f first %0d last %0d",
               desc.done.layer, desc.done.active_cycles, desc.done.busy_cycles,
               real'(desc.done.busy_cycles) / real'(desc.done.active_cycles), desc.done.first_beat,
               desc.done.last_beat);
      if (records > 0) begin
        $display("gap %0d", int'(desc.done.first_beat) - last_beat_prev - 1);
      end
      last_beat_prev = desc.done.last_beat;
      records <= records + 1;
    end
  end

  // why the compute walker did not issue
  int stall_ready = 0;
  int stall_weights = 0;
  int stall_params = 0;
  int stall_space = 0;
  int stall_room = 0;
  int stall_seg = 0;
  int stall_other = 0;

  always @(posedge clk) begin
    if (rst_n && records < descs.size() && !beat.valid) begin
      if (u_seq.u_compute.state != u_seq.u_compute.C_ROW) stall_other++;
      else if (!u_seq.u_compute.ready_ok) stall_ready++;
      else if (!u_seq.u_compute.weights_ok) stall_weights++;
      else if (!u_seq.u_compute.params_ok) stall_params++;
      else if (!u_seq.u_compute.space_ok) stall_space++;
      else if (!u_seq.u_compute.room_ok) stall_room++;
      else stall_seg++;
    end
  end

  // requests per completed layer, and the last slot sizes that a sweep reached
  task automatic check_slots();
    int reached[2][int];
    int full[2];
    full = '{0, 0};
    foreach (descs[i]) begin
      int t;
      t = descs[i].tag;
      if (exp_cause[i] == CAUSE_OK) begin
        if (!got_requests.exists(t) || got_requests[t] != exp_requests[t])
          fail($sformatf("layer %0d: %0d write requests, expected %0d", i,
                         got_requests.exists(t) ? got_requests[t] : 0, exp_requests[t]));
      end
      if (sweep && last_slot_rows.exists(t)) begin
        int m;
        m = (descs[i].out_ch_pitch == descs[i].out_width) ? 1 : 0;
        reached[m][last_slot_rows[t]] = 1;
        if (plan_slot_rows[t] > full[m]) full[m] = plan_slot_rows[t];
      end
    end
    if (sweep) begin
      for (int m = 0; m < 2; m++) begin
        if (full[m] == 0) fail($sformatf("sweep mode %0d has no layer", m));
        for (int n = 1; n <= full[m]; n++) begin
          if (!reached[m].exists(n))
            fail($sformatf("sweep mode %0d: no last slot of %0d rows", m, n));
        end
        $display("sweep mode %0d: last slots of 1 to %0d rows", m, full[m]);
      end
    end
  endtask

  // every output row of every layer written once
  task automatic check_written();
    foreach (descs[i]) begin
      for (int c = 0; c < descs[i].out_channels; c++) begin
        for (int y = 0; y < descs[i].out_height; y++) begin
          string key;
          key = $sformatf("%0d/%0d/%0d", descs[i].tag, c, y);
          if (exp_cause[i] != CAUSE_OK) break;
          if (!written.exists(key)) fail($sformatf("row never written %s", key));
        end
      end
    end
  endtask

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("test=%d", test));
    void'($value$plusargs("rd_lat_min=%d", rd_lat_min));
    void'($value$plusargs("rd_lat_max=%d", rd_lat_max));
    void'($value$plusargs("port_stall=%d", port_stall));
    void'($urandom(seed));
    foreach (act_store[i]) act_store[i].valid = 1'b0;
    foreach (obuf_owner[i]) obuf_owner[i].valid = 1'b0;
    case (test)
      0: begin
        descs.push_back(make_desc(0, KERNEL_3X3, 8, 6, 8, 16, 0, 0, 4'b1111, 0));
      end
      1: begin
        descs.push_back(make_desc(0, KERNEL_3X3, 56, 56, 64, 64, 0, 0, 4'b1111, 1));
      end
      2: begin
        descs.push_back(make_desc(0, KERNEL_DW3X3, 56, 56, 64, 64, 0, 0, 4'b1111, 1));
      end
      3: begin
        descs.push_back(make_desc(0, KERNEL_3X3, 37, 21, 13, 32, 1, 0, 4'b0101, 0));
        descs.push_back(make_desc(1, KERNEL_1X1, 40, 9, 80, 16, 0, 0, 4'b0000, 0));
        descs.push_back(make_desc(2, KERNEL_DW3X3, 70, 11, 37, 37, 0, 1, 4'b1111, 0));
        descs.push_back(make_desc(3, KERNEL_3X3, 9, 9, 5, 16, 0, 1, 4'b0011, 0));
        descs.push_back(make_desc(4, KERNEL_1X1, 33, 7, 3, 32, 1, 0, 4'b0000, 0));
      end
      4: begin
        descs.push_back(make_desc(0, KERNEL_3X3, 512, 3, 300, 32, 0, 0, 4'b1111, 0));
        descs.push_back(make_desc(1, KERNEL_3X3, 1, 1, 1, 16, 0, 0, 4'b1111, 0));
        descs.push_back(make_desc(2, KERNEL_DW3X3, 300, 40, 20, 20, 1, 0, 4'b1010, 0));
      end
      5: begin
        descs.push_back(make_desc(0, KERNEL_3X3, 56, 56, 64, 64, 0, 0, 4'b1111, 1));
        descs.push_back(make_desc(1, KERNEL_3X3, 56, 56, 64, 64, 0, 0, 4'b1111, 1));
      end
      6, 7, 8: begin
        desc_t d;
        descs.push_back(make_desc(0, KERNEL_3X3, 56, 56, 64, 64, 0, 0, 4'b1111, 1));
        d = make_desc(1, KERNEL_3X3, 56, 56, 64, 64, 0, 0, 4'b1111, 1);
        d.in_base = descs[0].out_base;
        d.in_row_pitch = descs[0].out_row_pitch;
        d.in_ch_pitch = descs[0].out_ch_pitch;
        if (test == 7) d.in_width = 55;
        if (test == 8) begin
          d.out_base = descs[0].out_base + 32'h100;
          d.in_base = descs[0].in_base;
          d.in_row_pitch = descs[0].in_row_pitch;
          d.in_ch_pitch = descs[0].in_ch_pitch;
        end
        descs.push_back(d);
      end
      9: begin
        desc_t d;
        descs.push_back(make_desc(0, KERNEL_DW3X3, 30, 20, 40, 40, 0, 0, 4'b1111, 0));
        d = make_desc(1, KERNEL_3X3, 30, 20, 40, 32, 1, 0, 4'b1111, 0);
        d.in_base = descs[0].out_base;
        d.in_row_pitch = descs[0].out_row_pitch;
        d.in_ch_pitch = descs[0].out_ch_pitch;
        descs.push_back(d);
        d = make_desc(2, KERNEL_1X1, 15, 10, 32, 48, 0, 0, 4'b0000, 0);
        d.in_base = descs[1].out_base;
        d.in_row_pitch = descs[1].out_row_pitch;
        d.in_ch_pitch = descs[1].out_ch_pitch;
        descs.push_back(d);
        d = make_desc(3, KERNEL_3X3, 15, 10, 48, 16, 0, 1, 4'b1111, 0);
        d.in_base = descs[2].out_base;
        d.in_row_pitch = descs[2].out_row_pitch;
        d.in_ch_pitch = descs[2].out_ch_pitch;
        descs.push_back(d);
      end
      10, 11, 12, 13, 14, 15, 16: begin
        descs.push_back(make_desc(0, KERNEL_3X3, 30, 20, 24, 32, 0, 0, 4'b1111, 0));
        descs.push_back(make_desc(1, KERNEL_DW3X3, 30, 20, 24, 24, 0, 0, 4'b1111, 0));
        descs.push_back(make_desc(2, KERNEL_1X1, 30, 20, 24, 16, 0, 0, 4'b0000, 0));
        descs.push_back(make_desc(3, KERNEL_3X3, 12, 10, 8, 16, 0, 0, 4'b1111, 0));
        descs.push_back(make_desc(4, KERNEL_3X3, 12, 10, 8, 16, 0, 0, 4'b1111, 0));
        hold_last = 1;
        exp_cause = '{CAUSE_OK, CAUSE_OK, CAUSE_CANCELLED, CAUSE_CANCELLED, CAUSE_OK};
        case (test)
          10: begin
            inject = INJECT_WEIGHT;
            inject_layer = 1;
            exp_cause[1] = CAUSE_WEIGHT_CODE;
          end
          11: begin
            inject = INJECT_READ;
            inject_layer = 1;
            inject_at = 50;
            exp_cause[1] = CAUSE_SLVERR;
          end
          12: begin
            inject = INJECT_PARAM;
            inject_layer = 1;
            exp_cause[1] = CAUSE_PARAM;
          end
          13: begin
            inject = INJECT_ABORT;
            inject_at = 2000;
            exp_cause = '{CAUSE_ABORT, CAUSE_CANCELLED, CAUSE_CANCELLED, CAUSE_CANCELLED, CAUSE_OK};
          end
          14: begin
            inject = INJECT_READ;
            inject_layer = 1;
            inject_at = 3;
            inject2 = INJECT_WRITE;
            inject2_layer = 0;
            inject2_at = 5;
            exp_cause = '{
                CAUSE_SLVERR,
                CAUSE_CANCELLED,
                CAUSE_CANCELLED,
                CAUSE_CANCELLED,
                CAUSE_OK
            };
          end
          15: begin
            inject = INJECT_WEIGHT;
            inject_layer = 0;
            exp_cause = '{
                CAUSE_WEIGHT_CODE,
                CAUSE_CANCELLED,
                CAUSE_CANCELLED,
                CAUSE_CANCELLED,
                CAUSE_OK
            };
          end
          default: begin
            inject = INJECT_ABORT;
            inject_at = 6;
            exp_cause = '{CAUSE_ABORT, CAUSE_CANCELLED, CAUSE_CANCELLED, CAUSE_CANCELLED, CAUSE_OK};
          end
        endcase
      end
      17: begin
        descs.push_back(make_desc(0, KERNEL_3X3, 4, 4, 1024, 16, 0, 0, 4'b1111, 1));
      end
      18: begin
        descs.push_back(make_desc(0, KERNEL_1X1, 14, 14, 32, 128, 0, 0, 4'b0000, 1));
        descs.push_back(make_desc(1, KERNEL_1X1, 14, 14, 32, 128, 0, 0, 4'b0000, 1));
      end
      19: begin
        descs.push_back(make_desc(0, KERNEL_DW3X3, 56, 56, 64, 64, 0, 0, 4'b1111, 1));
        descs.push_back(make_desc(1, KERNEL_DW3X3, 56, 56, 64, 64, 0, 0, 4'b1111, 1));
      end
      // an abort that reaches the sequencer just after the last record is dropped
      20: begin
        descs.push_back(make_desc(0, KERNEL_3X3, 8, 6, 8, 16, 0, 0, 4'b1111, 0));
        descs.push_back(make_desc(1, KERNEL_1X1, 10, 4, 8, 16, 0, 0, 4'b0000, 0));
        inject = INJECT_ABORT_LATE;
      end

      // partial depthwise groups with bad records past C, then one on a real channel
      21, 22: begin
        descs.push_back(make_desc(0, KERNEL_DW3X3, 30, 12, 37, 37, 0, 0, 4'b1111, 0));
        descs.push_back(make_desc(1, KERNEL_DW3X3, 26, 10, 20, 20, 0, 1, 4'b1111, 0));
        bad_unused = 1;
        if (test == 22) begin
          hold_last = 1;
          inject = INJECT_PARAM_LANE;
          inject_layer = 0;
          exp_cause = '{CAUSE_PARAM, CAUSE_OK};
        end
      end
      // two producers write the channel halves of a planar tensor, one reader takes it
      // whole and one a slice across both halves; in test 26 the second producer gets a
      // write error while the reader waits on its rows, and in test 27 the first producer's
      // slot is taken by a new layer while the reader holds a lookup naming it
      23, 26, 27: begin
        desc_t d;
        d = make_desc(0, KERNEL_3X3, 20, 14, 8, 32, 0, 0, 4'b1111, 0);
        d.out_base = 32'h0800_0021;
        d.out_row_pitch = 32'd23;
        d.out_ch_pitch = 32'd325;
        descs.push_back(d);
        d = make_desc(1, KERNEL_3X3, 20, 14, 16, 32, 0, 0, 4'b1111, 0);
        d.out_base = 32'h0800_0021 + 32 * 325;
        d.out_row_pitch = 32'd23;
        d.out_ch_pitch = 32'd325;
        descs.push_back(d);
        d = make_desc(2, KERNEL_3X3, 20, 14, 64, 16, 0, 0, 4'b1111, 0);
        d.in_base = 32'h0800_0021;
        d.in_row_pitch = 32'd23;
        d.in_ch_pitch = 32'd325;
        descs.push_back(d);
        d = make_desc(3, KERNEL_1X1, 20, 14, 32, 16, 0, 0, 4'b0000, 0);
        d.in_base = 32'h0800_0021 + 16 * 325;
        d.in_row_pitch = 32'd23;
        d.in_ch_pitch = 32'd325;
        if (test == 26) begin
          d = make_desc(3, KERNEL_3X3, 12, 10, 8, 16, 0, 0, 4'b1111, 0);
          hold_last = 1;
          inject2 = INJECT_WRITE;
          inject2_layer = 1;
          inject2_at = 70;
          exp_cause = '{CAUSE_OK, CAUSE_SLVERR, CAUSE_CANCELLED, CAUSE_OK};
        end
        descs.push_back(d);
        if (test == 27) begin
          descs.push_back(make_desc(4, KERNEL_3X3, 12, 10, 8, 16, 0, 0, 4'b1111, 0));
          hold_reads = 1;
        end
        expect_early = (test != 26);
      end

      // row-interleaved tensor: a depthwise producer of 20 channels, a gap read from
      // memory, and a second producer at channel 32
      24, 36: begin
        desc_t d;
        d = make_desc(0, KERNEL_DW3X3, 12, 10, 20, 20, 0, 0, 4'b1111, 0);
        d.out_base = 32'h0a00_0005;
        d.out_row_pitch = 32'd772;
        d.out_ch_pitch = 32'd12;
        descs.push_back(d);
        d = make_desc(1, KERNEL_3X3, 12, 10, 8, 32, 0, 0, 4'b1111, 0);
        d.out_base = 32'h0a00_0005 + 32 * 12;
        d.out_row_pitch = 32'd772;
        d.out_ch_pitch = 32'd12;
        descs.push_back(d);
        d = make_desc(2, KERNEL_3X3, 12, 10, 64, 16, 0, 0, 4'b1111, 0);
        d.in_base = 32'h0a00_0005;
        d.in_row_pitch = 32'd772;
        d.in_ch_pitch = 32'd12;
        if (test == 36) begin
          d = make_desc(2, KERNEL_1X1, 12, 10, 64, 16, 0, 0, 4'b0000, 0);
          d.in_base = 32'h0a00_0005;
          d.in_row_pitch = 32'd772;
          d.in_ch_pitch = 32'd12;
        end
        descs.push_back(d);
        expect_early = 1;
      end

      // row-interleaved inputs read by rows: a partial depthwise group, 3x3 and 1x1 at
      // stride 2, a 1x1 of width 1 whose 1,024 channels need two requests per row, and a
      // single channel, which is read by channel
      37: begin
        descs.push_back(interleave_input(make_desc(0, KERNEL_DW3X3, 56, 20, 40, 40, 0, 0, 4'b1111,
                                                   1), 0));
        descs.push_back(interleave_input(make_desc(1, KERNEL_3X3, 20, 15, 24, 16, 1, 0, 4'b1111, 0),
                                         3));
        descs.push_back(interleave_input(make_desc(2, KERNEL_1X1, 30, 9, 50, 16, 1, 0, 4'b0000, 1),
                                         0));
        descs.push_back(interleave_input(make_desc(3, KERNEL_1X1, 1, 2, 1024, 16, 0, 0, 4'b0000, 1),
                                         0));
        descs.push_back(interleave_input(make_desc(4, KERNEL_1X1, 20, 5, 1, 16, 0, 0, 4'b0000, 1),
                                         3));
        for (int i = 0; i < 4; i++) expect_row_wise[i] = 1;
        expect_split = 1;
      end

      // a slice inside one producer starts early, a slice offset by 8 channels waits
      25: begin
        desc_t d;
        d = make_desc(0, KERNEL_3X3, 16, 9, 8, 48, 0, 0, 4'b1111, 1);
        d.out_base = 32'h0c00_0007;
        descs.push_back(d);
        d = make_desc(1, KERNEL_1X1, 16, 9, 32, 16, 0, 0, 4'b0000, 1);
        d.in_base = 32'h0c00_0007 + 16 * 144;
        // the weight blob (one 1,152-byte block) ends on the byte before the producer's output
        d.wgt_base = 32'h0c00_0007 - 1152;
        descs.push_back(d);
        expect_early_layer = 1;
        d = make_desc(2, KERNEL_3X3, 16, 9, 8, 32, 0, 0, 4'b1111, 1);
        d.out_base = 32'h0e00_0009;
        descs.push_back(d);
        d = make_desc(3, KERNEL_3X3, 16, 9, 48, 16, 0, 0, 4'b1111, 1);
        d.in_base = 32'h0e00_0009 - 8 * 144;
        descs.push_back(d);
        expect_early = 1;
      end

      // a slice past the end of a row-interleaved producer whose row pitch leaves no room
      // for the extra channels, so channels 32 to 47 alias the producer's next rows and
      // the reader must wait for completion; then a slice past the end of a dense planar
      // producer, which matches with the channel pitch exactly equal to the plane
      28: begin
        desc_t d;
        d = make_desc(0, KERNEL_3X3, 16, 9, 8, 32, 0, 0, 4'b1111, 0);
        d.out_base = 32'h0a00_0005;
        d.out_row_pitch = 32'd512;
        d.out_ch_pitch = 32'd16;
        descs.push_back(d);
        d = make_desc(1, KERNEL_1X1, 16, 9, 32, 16, 0, 0, 4'b0000, 0);
        d.in_base = 32'h0a00_0005 + 16 * 16;
        d.in_row_pitch = 32'd512;
        d.in_ch_pitch = 32'd16;
        descs.push_back(d);
        d = make_desc(2, KERNEL_3X3, 16, 9, 8, 32, 0, 0, 4'b1111, 1);
        d.out_base = 32'h0e00_0009;
        descs.push_back(d);
        d = make_desc(3, KERNEL_1X1, 16, 9, 32, 16, 0, 0, 4'b0000, 1);
        d.in_base = 32'h0e00_0009 + 16 * 144;
        descs.push_back(d);
        expect_early_layer = 3;
      end
      // last slot of every size from one row to a full slot, planar and row-interleaved,
      // and in test 31 with pooling
      29, 30, 31: begin
        for (int r = 1; r <= (test == 31 ? 8 : 16); r++) begin
          for (int m = 0; m < 2; m++) begin
            desc_t d;
            int n;
            n = descs.size();
            case (test)
              29: d = make_desc(n, KERNEL_DW3X3, 64, 64 + r, 20, 20, 0, 0, 4'b1111, 0);
              30: d = make_desc(n, KERNEL_3X3, 64, 16 + r, 4, 16, 0, 0, 4'b1111, 0);
              default: d = make_desc(n, KERNEL_3X3, 64, 16 + 2 * r, 4, 16, 0, 1, 4'b1111, 0);
            endcase
            if (m == 1) begin
              d.out_ch_pitch  = 32'(d.out_width);
              d.out_row_pitch = 32'(d.out_channels) * 32'(d.out_width) + 3;
            end
            descs.push_back(d);
          end
        end
        sweep = 1;
      end
      // narrow 1x1 layers whose bands of all channels would be short
      32: begin
        descs.push_back(make_desc(0, KERNEL_1X1, 1, 16, 400, 16, 0, 0, 4'b0000, 1));
        descs.push_back(make_desc(1, KERNEL_1X1, 2, 30, 90, 16, 0, 0, 4'b0000, 0));
        descs.push_back(make_desc(2, KERNEL_1X1, 40, 9, 300, 16, 0, 0, 4'b0000, 1));
      end
      // an abort that meets the OK record of layer 0 goes to layer 1 when it is held (33),
      // and is dropped when no layer is held or queued (34)
      33, 34: begin
        descs.push_back(make_desc(0, KERNEL_3X3, 8, 6, 8, 16, 0, 0, 4'b1111, 0));
        if (test == 33) descs.push_back(make_desc(1, KERNEL_3X3, 30, 20, 24, 32, 0, 0, 4'b1111, 0));
        descs.push_back(make_desc(descs.size(), KERNEL_3X3, 12, 10, 8, 16, 0, 0, 4'b1111, 0));
        hold_last = 1;
        inject = INJECT_ABORT_MEET;
        inject_layer = 0;
        if (test == 33) begin
          exp_cause = '{CAUSE_OK, CAUSE_ABORT, CAUSE_OK};
        end else begin
          exp_flushes = 0;
        end
      end
      // a 1x1 reader of a channel slice of a taller producer, whose channel span alone
      // makes the reader's input overlap the producer's output
      35: begin
        desc_t d;
        d = make_desc(0, KERNEL_3X3, 16, 40, 32, 32, 0, 0, 4'b1111, 0);
        d.out_base = 32'h0a00_0005;
        d.out_row_pitch = 32'd512;
        d.out_ch_pitch = 32'd16;
        descs.push_back(d);
        d = make_desc(1, KERNEL_1X1, 16, 40, 32, 16, 0, 0, 4'b0000, 0);
        d.in_base = 32'h0a00_0005 + 16 * 16;
        d.in_row_pitch = 32'd512;
        d.in_ch_pitch = 32'd16;
        descs.push_back(d);
      end
      default: ;
    endcase
    while (exp_cause.size() < descs.size()) exp_cause.push_back(CAUSE_OK);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    while (records < descs.size() && cycle < timeout && errors < 20) @(posedge clk);
    repeat (50) @(posedge clk);
    if (records < descs.size()) fail($sformatf("only %0d records", records));
    if (expected.size() != 0) fail($sformatf("%0d segments missing", expected.size()));
    if (inject == INJECT_ABORT_LATE) begin
      if (flushes != 0 || u_seq.desc.draining || !u_seq.desc.idle) fail("late abort not dropped");
    end else if (inject != INJECT_NONE && flushes != exp_flushes) begin
      fail($sformatf("%0d flushes", flushes));
    end
    check_written();
    check_slots();
    if (expect_early && early_reads == 0) fail("no read started on a row watermark");
    if (expect_early_layer >= 0 && !early_by.exists(expect_early_layer))
      fail($sformatf("layer %0d started no read on a row watermark", expect_early_layer));
    if (hold_reads && !reuse_seen) fail("producer slot not reused under a held lookup");
    if (expect_split && split_reads == 0) fail("no row-wise read split");
    if (expect_row_wise.size() != 0 && row_wise_reads == 0) fail("no row-wise read");

    // tiles of one producer group go by rows, a tile over two producers by channels
    if (test == 24 && row_wise_early == 0) fail("no row-wise read started on a row watermark");
    if (test == 36 && chan_early == 0) fail("no channel read started on a row watermark");
    $display("act reads: %0d row-wise (%0d split, %0d on a watermark), %0d by channel (%0d on a watermark)",
             row_wise_reads, split_reads, row_wise_early, chan_reads, chan_early);
    if (bad_unused && unused_marked == 0) fail("no partial depthwise group loaded");
    if (inject == INJECT_ABORT_MEET && !meet_seen) fail("abort never met a record");
    if (inject == INJECT_ABORT_MEET && (u_seq.desc.draining || !u_seq.desc.idle))
      fail("engine not idle after the abort");
    $display(
        "idle array cycles: lines %0d weights %0d params %0d space %0d room %0d seg %0d other %0d",
        stall_ready, stall_weights, stall_params, stall_space, stall_room, stall_seg, stall_other);
    if (errors == 0) $display("PASS test %0d seed %0d cycles %0d", test, seed, cycle);
    else $display("FAIL test %0d seed %0d errors %0d", test, seed, errors);
    $finish;
  end

endmodule
