  // behavioural stand-ins for gw_nlu_csr, gw_dma, the datapath and gw_nlu_eval

  typedef struct {
    int layer;
    int unsigned addr;
    int len;
    int req;
    bit last;
    longint ready_at;
  } burst_t;

  typedef struct {
    nlu_cmd_t c;
    int req;
  } dp_t;

  typedef struct {
    longint at;
    int layer;
    nlu_pass_e pass;
    int sat;
    bit has_slot;
    int oslot;
  } ret_t;

  typedef struct {
    wr_req_t w;
    int beats_left;
    int burst_left;
    int slot;
    longint done_at;
    bit err;
  } wjob_t;

  typedef struct {
    longint at;
    int layer;
    int slot;
    bit err;
    int unsigned addr;
  } pulse_t;

  // csr side
  bit hold_push = 0;
  bit abort_pulse = 0;

  // read side
  rd_req_t rd_pairs[$];
  nlu_cmd_t cmd_pairs[$];
  burst_t burstq[$];
  burst_t rd_out[$];
  longint req_done[int];
  int rd_req_count = 0;
  int rd_beats_total = 0;
  int err_layer = -1;
  int err_req = -1;
  int unsigned err_addr_sent = 0;
  bit err_sent = 0;
  desc_c werr_item = null;
  bit werr_sent = 0;

  // datapath
  dp_t dq[$];
  ret_t retq[$];
  int cmd_count = 0;
  longint dp_free = 0;
  longint table_ready[TABLE_SETS];
  longint recip_ready[VSLOT_SETS];
  longint eval_busy_until = 0;
  desc_c set_owner[TABLE_SETS];

  // output slots
  bit slot_held[OSLOTS];
  bit slot_retired[OSLOTS];
  nlu_cmd_t slot_cmd[OSLOTS];
  rd_req_t slot_rd[OSLOTS];

  // write side
  wjob_t wq[$];
  wjob_t wactive[$];
  longint bq[$];
  pulse_t srcq[$];
  pulse_t doneq[$];
  longint last_done_at = 0;
  int wr_beats_total = 0;

  function automatic int beats_of(int unsigned base, int unsigned pitch, int rows, int bytes);
    int total = 0;
    if (pitch == bytes) begin
      int unsigned first = base >> 4;
      int unsigned last = (base + rows * bytes - 1) >> 4;
      return int'(last - first + 1);
    end
    for (int i = 0; i < rows; i++) begin
      int unsigned a = base + i * pitch;
      total += int'(((a + bytes - 1) >> 4) - (a >> 4) + 1);
    end
    return total;
  endfunction

  function automatic void split_read(rd_req_t r, int id);
    int rows = (r.pitch == ADDR_W'(r.row_bytes)) ? 1 : int'(r.rows);
    int bytes = (r.pitch == ADDR_W'(r.row_bytes)) ? int'(r.rows) * int'(r.row_bytes) : int'(r.row_bytes);
    for (int i = 0; i < rows; i++) begin
      int unsigned a = (r.base + i * r.pitch) & ~32'hf;
      int unsigned e = r.base + i * r.pitch + bytes - 1;
      while (a <= e) begin
        burst_t bu;
        int len = int'((e >> 4) - (a >> 4) + 1);
        int page = int'((PAGE_BYTES - (a % PAGE_BYTES)) / 16);
        if (len > RD_BURST_BEATS) len = RD_BURST_BEATS;
        if (len > page) len = page;
        bu.layer = int'(r.layer);
        bu.addr = a;
        bu.len = len;
        bu.req = id;
        bu.last = 1'b0;
        bu.ready_at = 0;
        burstq.push_back(bu);
        a += len * 16;
      end
    end
    burstq[$].last = 1'b1;
  endfunction

  always @(posedge clk) begin
    now++;
    desc.cycle <= STAT_W'(now);
    if (!rst_n) begin
      desc.desc_valid <= 1'b0;
      desc.abort_req <= 1'b0;
      rd_req.ready <= 1'b0;
      cmd.ready <= 1'b0;
      wr_req.ready <= 1'b0;
      wr_req.src_done <= 1'b0;
      wr_req.done <= 1'b0;
      wr_req.done_err <= 1'b0;
      retire.valid <= 1'b0;
      eval.req_ready <= 1'b0;
      eval.done <= 1'b0;
      dma_ctl.err_valid <= 1'b0;
      dma_ctl.rd_idle <= 1'b1;
      dma_ctl.wr_idle <= 1'b1;
    end else begin
      // descriptor queue
      if (desc.desc_valid && desc.desc_ready) begin
        automatic desc_c item = pushq.pop_front();
        item.popped_at = now;
        by_layer[item.layer] = item;
      end
      desc.desc_valid <= pushq.size() > 0 && !hold_push;
      if (pushq.size() > 0) desc.desc <= pushq[0].d;
      desc.abort_req <= abort_pulse;
      abort_pulse = 0;
      if (desc.done_valid) check_record();

      // table fills
      eval.done <= 1'b0;
      if (eval.req_valid && eval.req_ready) begin
        check_fill();
        eval_busy_until = now + 300;
        table_ready[eval.req.tset] = now + 300;
      end
      if (eval_busy_until == now) eval.done <= 1'b1;
      eval.req_ready <= now >= eval_busy_until && !chance(stall);

      // read requests and their commands, paired in order
      if (rd_req.valid && rd_req.ready) begin
        rd_pairs.push_back(rd_req.req);
        if (by_layer[rd_req.req.layer] != null && by_layer[rd_req.req.layer].first_rd < 0) begin
          by_layer[rd_req.req.layer].first_rd = now;
        end
        split_read(rd_req.req, rd_req_count);
        rd_req_count++;
      end
      if (cmd.valid && cmd.ready) begin
        cmd_pairs.push_back(cmd.cmd);
        dq.push_back('{c: cmd.cmd, req: cmd_count});
        cmd_count++;
      end
      while (rd_pairs.size() > 0 && cmd_pairs.size() > 0) begin
        check_cmd(cmd_pairs.pop_front(), rd_pairs.pop_front());
      end
      rd_req.ready <= burstq.size() < 64 && !chance(stall);
      cmd.ready <= dq.size() < 8 && !chance(stall);

      // bursts: issue, then data in order
      if (rd_out.size() < RD_OUTSTANDING && burstq.size() > 0 && !chance(stall)) begin
        automatic burst_t bu = burstq.pop_front();
        if (dma_ctl.squash[bu.layer]) begin
          if (bu.last) req_done[bu.req] = -1;
        end else begin
          bu.ready_at = now + pick(lat_min, lat_max);
          rd_out.push_back(bu);
        end
      end
      dma_ctl.err_valid <= 1'b0;
      if (rd_out.size() > 0 && rd_out[0].ready_at <= now && !chance(stall)) begin
        automatic desc_c owner = by_layer[rd_out[0].layer];
        rd_beats_total++;
        if (owner != null) begin
          owner.read_beats++;
          if (owner.first_r_beat < 0) owner.first_r_beat = now;
          owner.last_rd_data = now;
        end
        rd_out[0].len--;
        if (rd_out[0].len == 0) begin
          automatic burst_t bu = rd_out.pop_front();
          if (bu.req == err_req && !err_sent) begin
            err_sent = 1;
            err_addr_sent = bu.addr;
            dma_ctl.err_valid <= 1'b1;
            dma_ctl.err_layer <= LAYER_W'(bu.layer);
            dma_ctl.err_resp <= RESP_SLVERR;
            dma_ctl.err_addr <= bu.addr;
            dma_ctl.err_write <= 1'b0;
          end
          if (bu.last) req_done[bu.req] = now;
        end
      end
      dma_ctl.rd_idle <= burstq.size() == 0 && rd_out.size() == 0;

      // datapath: one command a cycle, after its data, its table and its reciprocals
      if (cmd.flush) begin
        dq.delete();
        retq.delete();
        foreach (slot_held[s]) begin
          slot_held[s] = 1'b0;
          slot_retired[s] = 1'b0;
        end
      end else if (dq.size() > 0) begin
        automatic dp_t h = dq[0];
        if (cmd.squash[h.c.layer]) begin
          void'(dq.pop_front());
          if (chance(50)) retq.push_back('{at: now + 2, layer: int'(h.c.layer), pass: h.c.pass,
                                           sat: 0, has_slot: 0, oslot: 0});
        end else if (req_done.exists(h.req) && req_done[h.req] >= 0) begin
          automatic longint fin;
          automatic int beats = int'(h.c.rows) * ((int'(h.c.row_bytes) + 15) / 16);
          fin = dp_free + beats;
          if (req_done[h.req] + 4 > fin) fin = req_done[h.req] + 4;
          if (table_ready[h.c.tset] + beats > fin) fin = table_ready[h.c.tset] + beats;
          if (h.c.pass == PASS_OUT && recip_ready[h.c.sset] + beats > fin) begin
            fin = recip_ready[h.c.sset] + beats;
          end
          dp_free = fin;
          if (h.c.pass == PASS_SUM && h.c.group_last) begin
            recip_ready[h.c.sset] = fin + 4 + h.c.group_slots + 20;
          end
          retq.push_back('{at: fin + 4, layer: int'(h.c.layer), pass: h.c.pass,
                           sat: (h.c.pass == PASS_ELEM || h.c.pass == PASS_OUT) ? pick(0, 3) : 0,
                           has_slot: h.c.pass == PASS_ELEM || h.c.pass == PASS_OUT,
                           oslot: int'(h.c.oslot)});
          void'(dq.pop_front());
        end
      end

      retire.valid <= 1'b0;
      if (retq.size() > 0 && retq[0].at <= now) begin
        automatic ret_t rt = retq.pop_front();
        retire.valid <= 1'b1;
        retire.layer <= LAYER_W'(rt.layer);
        retire.pass <= rt.pass;
        retire.saturated <= SAT_COUNT_W'(rt.sat);
        if (!dma_ctl.squash[rt.layer] && by_layer[rt.layer] != null) begin
          by_layer[rt.layer].retired++;
          by_layer[rt.layer].last_retire_at = now;
          by_layer[rt.layer].sat += rt.sat;
          if (rt.has_slot) slot_retired[rt.oslot] = 1'b1;
        end
      end

      // write requests: W beats after their burst is opened, B later, pulses in order
      if (wr_req.valid && wr_req.ready) begin
        automatic wjob_t j;
        check_write(wr_req.req, wr_req.across);
        j.w = wr_req.req;
        j.beats_left = beats_of(wr_req.req.base, wr_req.req.pitch, int'(wr_req.req.rows),
                                int'(wr_req.req.row_bytes));
        j.burst_left = 0;
        j.slot = int'(wr_req.req.src[OBUF_AW-1:OBUF_LAW]);
        j.done_at = 0;
        j.err = !werr_sent && werr_item != null && by_layer[wr_req.req.layer] == werr_item
            && !dma_ctl.squash[wr_req.req.layer];
        if (j.err) werr_sent = 1;
        wq.push_back(j);
      end
      wr_req.ready <= wq.size() < 2 && !chance(stall);
      while (bq.size() > 0 && bq[0] <= now) void'(bq.pop_front());
      if (wq.size() > 0 && !chance(stall)) begin
        if (wq[0].burst_left == 0 && bq.size() < WR_OUTSTANDING) begin
          wq[0].burst_left = (wq[0].beats_left > WR_BURST_BEATS) ? WR_BURST_BEATS : wq[0].beats_left;
        end
        if (wq[0].burst_left > 0) begin
          wq[0].burst_left--;
          wq[0].beats_left--;
          wr_beats_total++;
          if (by_layer[wq[0].w.layer] != null) by_layer[wq[0].w.layer].write_beats++;
          if (wq[0].burst_left == 0) begin
            automatic longint b_at = now + pick(lat_min, lat_max);
            if (bq.size() > 0 && bq[$] > b_at) b_at = bq[$];
            bq.push_back(b_at);
            if (b_at > wq[0].done_at) wq[0].done_at = b_at;
          end
          if (wq[0].beats_left == 0) begin
            automatic wjob_t j = wq.pop_front();
            if (j.done_at <= last_done_at) j.done_at = last_done_at + 1;
            last_done_at = j.done_at;
            srcq.push_back('{at: now + 1, layer: int'(j.w.layer), slot: j.slot, err: 0, addr: 0});
            doneq.push_back('{at: j.done_at, layer: int'(j.w.layer), slot: j.slot, err: j.err,
                              addr: j.w.base & ~32'hf});
          end
        end
      end
      wr_req.src_done <= 1'b0;
      if (srcq.size() > 0 && srcq[0].at <= now) begin
        automatic pulse_t p = srcq.pop_front();
        wr_req.src_done <= 1'b1;
        slot_held[p.slot] = 1'b0;
      end
      wr_req.done <= 1'b0;
      wr_req.done_err <= 1'b0;
      if (doneq.size() > 0 && doneq[0].at <= now) begin
        automatic pulse_t p = doneq.pop_front();
        wr_req.done <= 1'b1;
        wr_req.done_err <= p.err;
        if (p.err) begin
          // the burst report comes with the request's acknowledgement
          err_addr_sent = p.addr;
          dma_ctl.err_valid <= 1'b1;
          dma_ctl.err_layer <= LAYER_W'(p.layer);
          dma_ctl.err_resp <= RESP_SLVERR;
          dma_ctl.err_addr <= p.addr;
          dma_ctl.err_write <= 1'b1;
        end
        if (by_layer[p.layer] != null) by_layer[p.layer].last_wr_done = now;
      end
      dma_ctl.wr_idle <= wq.size() == 0 && bq.size() == 0 && srcq.size() == 0 && doneq.size() == 0;
    end
  end
