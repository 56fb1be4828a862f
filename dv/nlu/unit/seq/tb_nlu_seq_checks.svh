  // expected outcome of each record: -1 any, else a cause
  int expect_cause[int];
  bit abort_seen = 0;
  longint abort_time = -1;
  int records_ok = 0;

  function automatic bit is_classifier(desc_c item);
    return item.d.func == FUNC_SOFTMAX_C && item.d.width == 1 && item.d.height == 1
        && item.d.in_ch_pitch == 1 && item.d.out_ch_pitch == item.b;
  endfunction

  function automatic void check_fill();
    desc_c item = null;
    foreach (pushed[i]) begin
      if (item == null && pushed[i].popped_at >= 0 && !pushed[i].filled) begin
        item = pushed[i];
      end
    end
    if (item == null) begin
      fail("table fill with no descriptor waiting");
      return;
    end
    item.filled = 1;
    item.fill_at = now;
    if (eval.req.tset != item.d.layer[TSET_W-1:0]) begin
      fail($sformatf("layer %0d filled into set %0d", item.layer, eval.req.tset));
    end
    if (eval.req.func != item.d.func || eval.req.m != item.d.m || eval.req.k != item.d.k
        || eval.req.q != item.d.q || eval.req.zx != item.d.zx || eval.req.zy != item.d.zy
        || eval.req.out16 != item.d.out16) begin
      fail($sformatf("table fill fields differ from layer %0d", item.layer));
    end
    // a set is refilled only once every command of its last user has retired
    if (set_owner[eval.req.tset] != null) begin
      desc_c prev = set_owner[eval.req.tset];
      if (prev.retired != prev.cmds && !dma_ctl.squash[prev.layer]) begin
        fail($sformatf("set %0d refilled with %0d commands of layer %0d open", eval.req.tset,
                       prev.cmds - prev.retired, prev.layer));
      end
      prev.walk_over = 1;
    end
    set_owner[eval.req.tset] = item;
  endfunction

  function automatic void check_cmd(nlu_cmd_t c, rd_req_t r);
    desc_c item = by_layer[c.layer];
    int g;
    int b;
    if (item == null) begin
      fail("command of an unknown layer");
      return;
    end
    b = item.b;
    if (dma_ctl.squash[c.layer]) return;
    if (!item.filled) fail($sformatf("layer %0d command before its table fill", item.layer));
    if (item.walk_over) fail($sformatf("layer %0d command after its set was refilled", item.layer));
    if (r.client != CLIENT_ACT || r.layer != c.layer || r.rows != c.rows
        || r.row_bytes != c.row_bytes) begin
      fail("read and command differ");
    end
    if (c.rows == 0 || c.row_bytes == 0) fail("empty command");
    if (c.out16 != item.d.out16 || (c.pass == PASS_OUT && (c.q != item.d.q || c.zy != item.d.zy))) begin
      fail("output format of a command");
    end
    if (c.tset != item.d.layer[TSET_W-1:0]) fail("table set of a command");
    if (set_owner[c.tset] != item) begin
      fail($sformatf("layer %0d reads set %0d, last filled for layer %0d", item.layer, c.tset,
                     set_owner[c.tset] == null ? -1 : set_owner[c.tset].layer));
    end
    if ((c.pass == PASS_ELEM || c.pass == PASS_OUT)
        && int'(c.rows) * ((int'(c.row_bytes) * b + 31) / 32) > OSLOT_WORDS) begin
      fail($sformatf("command of %0d rows of %0d bytes overflows a slot", c.rows, c.row_bytes));
    end
    item.cmds++;

    // pass order
    if (item.d.func inside {FUNC_SIGMOID, FUNC_TANH}) begin
      if (c.pass != PASS_ELEM) fail("softmax pass in an element walk");
    end else begin
      bit want_lane = item.d.func == FUNC_SOFTMAX_C && !is_classifier(item);
      nlu_pass_e want;
      int bytes = int'(c.rows) * int'(c.row_bytes);
      if (c.per_lane != want_lane) fail("slot addressing");
      if (c.per_lane && (c.slot_base % 16 != 0 || c.slot_step % 16 != 0)) fail("lane slots");
      if (item.passes_over) fail("command after the last OUT pass");
      if (!item.started || item.max_open) begin
        want = PASS_MAX;
      end else if (item.sum_due && item.out_due) begin
        // OUT(g - 1) beside SUM(g): the pass with fewer input bytes in the phase, OUT on a tie
        want = (item.out_bytes <= item.sum_bytes) ? PASS_OUT : PASS_SUM;
      end else if (item.sum_due) begin
        want = PASS_SUM;
      end else if (item.out_due) begin
        want = PASS_OUT;
      end else begin
        // the next group's MAX pass, or the last group's OUT pass alone
        want = (c.pass == PASS_MAX) ? PASS_MAX : PASS_OUT;
        if (want == PASS_OUT) begin
          item.out_due = 1;
          item.out_open = 0;
          item.out_group = item.groups - 1;
          item.last_out = 1;
        end
      end
      if (c.pass != want) fail($sformatf("layer %0d pass %s, expected %s", item.layer,
                                         c.pass.name(), want.name()));
      item.started = 1;
      case (c.pass)
        PASS_MAX: begin
          if (c.group_first && item.max_open) fail("group_first inside a pass");
          if (!c.group_first && !item.max_open) fail("command outside a pass");
          if (c.group_first) begin
            item.groups++;
            item.group_sset[item.groups-1] = c.sset;
            item.group_slots[item.groups-1] = c.group_slots;
            if (item.groups > 1 && item.group_sset[item.groups-2] == c.sset) fail("slot sets do not alternate");
            item.max_open = 1;
          end
          g = item.groups - 1;
          if (c.group_last) begin
            item.max_open = 0;
            item.sum_due = 1;
            item.sum_open = 0;
            item.sum_group = g;
            item.sum_bytes = 0;
            item.out_due = g > 0;
            item.out_open = 0;
            item.out_group = g - 1;
            item.out_bytes = 0;
          end
        end
        PASS_SUM: begin
          if (c.group_first && item.sum_open) fail("group_first inside a pass");
          if (!c.group_first && !item.sum_open) fail("command outside a pass");
          item.sum_open = 1;
          item.sum_bytes += bytes;
          g = item.sum_group;
          if (c.group_last) begin
            item.sum_open = 0;
            item.sum_due = 0;
          end
        end
        default: begin
          if (c.group_first && item.out_open) fail("group_first inside a pass");
          if (!c.group_first && !item.out_open) fail("command outside a pass");
          item.out_open = 1;
          item.out_bytes += bytes;
          g = item.out_group;
          if (c.group_last) begin
            item.out_open = 0;
            item.out_due = 0;
            item.passes_over = item.last_out;
          end
        end
      endcase
      if (item.group_sset.exists(g) && (c.sset != item.group_sset[g] || c.group_slots != item.group_slots[g])) begin
        fail("group fields change within a group");
      end
    end

    // every byte of the command is an element, with a consistent slot
    for (int i = 0; i < int'(c.rows); i++) begin
      for (int j = 0; j < int'(c.row_bytes); j++) begin
        int unsigned a = r.base + i * r.pitch + j;
        int e;
        int slot;
        int v;
        if (!item.in_map.exists(a)) begin
          fail($sformatf("layer %0d reads %h, no element", item.layer, a));
          return;
        end
        e = int'(item.in_map[a]);
        slot = int'(c.slot_base) + i * int'(c.slot_step) + (c.per_lane ? j : 0);
        v = item.vector(e);
        case (c.pass)
          PASS_ELEM: begin
            item.elem_seen[e]++;
            if (item.elem_seen[e] > 1) fail("element read twice");
          end
          PASS_MAX: begin
            if (item.max_group[e] != -1) fail("element in two groups");
            item.max_group[e] = g;
            item.slot_of[e] = slot;
            if (slot >= int'(c.group_slots)) fail($sformatf("slot %0d beyond %0d", slot, c.group_slots));
            if (item.vec_group.exists(v) && item.vec_group[v] != g) fail("vector split over groups");
            if (item.vec_slot.exists(v) && item.vec_slot[v] != slot) fail("vector split over slots");
            if (item.slot_vec.exists(g * 1024 + slot) && item.slot_vec[g * 1024 + slot] != v) begin
              fail("two vectors share a slot");
            end
            item.vec_group[v] = g;
            item.vec_slot[v] = slot;
            item.slot_vec[g * 1024 + slot] = v;
          end
          default: begin
            if (item.max_group[e] != g || item.slot_of[e] != slot) begin
              fail($sformatf("%s pass of group %0d meets element %0d of group %0d slot %0d/%0d",
                             c.pass.name(), g, e, item.max_group[e], slot, item.slot_of[e]));
              return;
            end
            if (c.pass == PASS_SUM) item.sum_seen[e]++;
            else item.out_seen[e]++;
          end
        endcase
      end
    end

    if (c.pass == PASS_ELEM || c.pass == PASS_OUT) begin
      if (slot_held[c.oslot]) fail($sformatf("slot %0d taken twice", c.oslot));
      slot_held[c.oslot] = 1;
      slot_retired[c.oslot] = 0;
      slot_cmd[c.oslot] = c;
      slot_rd[c.oslot] = r;
    end
  endfunction

  function automatic void check_write(wr_req_t w, logic across);
    int s = int'(w.src[OBUF_AW-1:OBUF_LAW]);
    desc_c item = by_layer[w.layer];
    nlu_cmd_t c;
    rd_req_t r;
    if (across || w.src[OBUF_LAW-1:0] != '0 || s >= OSLOTS) fail("write source");
    if (dma_ctl.squash[w.layer]) return;
    if (!slot_held[s] || !slot_retired[s]) begin
      fail($sformatf("write of slot %0d before its command retired", s));
      return;
    end
    c = slot_cmd[s];
    r = slot_rd[s];
    if (item == null || c.layer != w.layer || w.rows != c.rows || int'(w.row_bytes) != int'(c.row_bytes) * item.b) begin
      fail("write does not match its command");
      return;
    end
    if (item.first_wr < 0) item.first_wr = now;
    for (int i = 0; i < int'(c.rows); i++) begin
      for (int j = 0; j < int'(c.row_bytes); j++) begin
        int e = int'(item.in_map[r.base + i * r.pitch + j]);
        if (item.out_addr(e) != w.base + i * w.pitch + item.b * j) begin
          fail($sformatf("layer %0d element %0d written at %h, expected %h", item.layer, e,
                         w.base + i * w.pitch + item.b * j, item.out_addr(e)));
          return;
        end
        item.written[e]++;
      end
    end
    slot_retired[s] = 0;
  endfunction

  function automatic void check_record();
    desc_c item;
    int want;
    if (record_index >= pushed.size()) begin
      fail("record with nothing pushed");
      return;
    end
    item = pushed[record_index];
    want = expect_cause.exists(record_index) ? expect_cause[record_index] : int'(CAUSE_OK);
    record_index++;
    if (int'(desc.done.layer) != item.layer) fail("record out of order");
    if (want == -1 && abort_time < 0) begin
      if (desc.done.cause != CAUSE_OK) fail("record other than OK before the abort");
    end else if (want == -1) begin
      // abort: OK for those done before it, ABORTED for those held, CANCELLED for those queued
      if (item.popped_at < 0 || item.popped_at > abort_time) begin
        if (desc.done.cause != CAUSE_CANCELLED) fail("a queued descriptor not CANCELLED");
      end else if (desc.done.cause == CAUSE_CANCELLED) begin
        fail($sformatf("layer %0d held at the abort but CANCELLED", item.layer));
      end else if (abort_seen && desc.done.cause == CAUSE_OK) begin
        fail("OK record after an ABORTED one");
      end
      if (desc.done.cause == CAUSE_ABORT) abort_seen = 1;
      if (desc.done.cause != CAUSE_OK) return;
    end else if (want == -2) begin
      // held descriptors ahead of the failing one that an abort reached
      if (!(desc.done.cause inside {CAUSE_OK, CAUSE_ABORT})) fail("cause ahead of the failing one");
      if (desc.done.cause != CAUSE_OK) return;
    end else if (int'(desc.done.cause) != want) begin
      fail($sformatf("layer %0d cause %0d, expected %0d", item.layer, desc.done.cause, want));
      return;
    end
    if (desc.done.cause == CAUSE_SLVERR && desc.done.err_addr != err_addr_sent) fail("error address");
    if (desc.done.cause == CAUSE_CANCELLED && desc.done.saturated != 0) fail("cancelled record counts");
    if (desc.done.cause != CAUSE_OK) return;
    records_ok++;
    if (int'(desc.done.saturated) != item.sat) begin
      fail($sformatf("layer %0d saturated %0d, expected %0d", item.layer, desc.done.saturated, item.sat));
    end
    if (longint'(desc.done.cycles) > now - item.popped_at || desc.done.cycles == 0) fail("record cycles");
    for (int e = 0; e < item.n; e++) begin
      if (item.d.func inside {FUNC_SIGMOID, FUNC_TANH}) begin
        if (item.elem_seen[e] != 1 || item.written[e] != 1) begin
          fail($sformatf("layer %0d element %0d read %0d written %0d", item.layer, e,
                         item.elem_seen[e], item.written[e]));
          return;
        end
      end else if (item.max_group[e] < 0 || item.sum_seen[e] != 1 || item.out_seen[e] != 1
                   || item.written[e] != 1) begin
        fail($sformatf("layer %0d element %0d group %0d sum %0d out %0d written %0d", item.layer, e,
                       item.max_group[e], item.sum_seen[e], item.out_seen[e], item.written[e]));
        return;
      end
    end
    if (item.groups > 0 && !item.passes_over) begin
      fail("softmax passes did not end with the last OUT");
    end

    // hazards against every older descriptor that completed
    for (int i = 0; i < record_index - 1; i++) begin
      desc_c older = pushed[i];
      if (meet(older.d.out_base, older.d.out_last, item.d.in_base, item.d.in_last)
          && item.first_rd <= older.last_wr_done) begin
        fail($sformatf("layer %0d read before layer %0d's writes were acknowledged", item.layer, older.layer));
      end
      if ((meet(older.d.out_base, older.d.out_last, item.d.out_base, item.d.out_last)
           || meet(older.d.in_base, older.d.in_last, item.d.out_base, item.d.out_last))
          && (item.first_wr <= older.last_wr_done || item.first_wr <= older.last_rd_data)) begin
        fail($sformatf("layer %0d wrote before layer %0d had finished", item.layer, older.layer));
      end
    end
  endfunction
