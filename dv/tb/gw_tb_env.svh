class gw_tb_env;
  localparam bit [11:0] RegId = 12'h000;
  localparam bit [11:0] RegCtrl = 12'h004;
  localparam bit [11:0] RegStatus = 12'h008;
  localparam bit [11:0] RegIrqStatus = 12'h00c;
  localparam bit [11:0] RegIrqEnable = 12'h010;
  localparam bit [11:0] RegErrStatus = 12'h014;
  localparam bit [11:0] RegErrLayer = 12'h018;
  localparam bit [11:0] RegErrAddr = 12'h01c;
  localparam bit [11:0] RegErrCheck = 12'h020;
  localparam bit [11:0] RegCycle = 12'h024;
  localparam bit [11:0] RegStaging = 12'h040;
  localparam bit [11:0] RegPush = 12'h070;
  localparam bit [11:0] RegRecInfo = 12'h080;
  localparam bit [11:0] RegRecSaturated = 12'h084;
  localparam bit [11:0] RegRecActive = 12'h088;
  localparam bit [11:0] RegRecBusy = 12'h08c;
  localparam bit [11:0] RegRecFirstBeat = 12'h090;
  localparam bit [11:0] RegRecLastBeat = 12'h094;
  localparam bit [11:0] RegRecPop = 12'h098;
  localparam bit [31:0] IdValue = 32'h4757_0100;
  localparam longint AbortCycles = 8;

  localparam int CauseOk = 0;
  localparam int CauseWeightCode = 1;
  localparam int CauseParam = 2;
  localparam int CauseSlverr = 3;
  localparam int CauseDecerr = 4;
  localparam int CauseAbort = 5;
  localparam int CauseCancelled = 6;

  virtual gw_tb_apb_if apb_vif;
  virtual gw_tb_axi_if axi_vif;
  gw_tb_rng rng;
  gw_tb_rng memory_rng;
  gw_tb_plan plan;
  gw_tb_mem memory;
  gw_tb_scoreboard board;
  gw_tb_apb_driver apb;
  gw_tb_axi_memory axi;
  gw_tb_axi_monitor monitor;
  gw_tb_sampler coverage;

  longint cycle;
  string test_name;

  // time of the last step, so that a task can wait for the monitor to see the current edge
  time stepped_at = -1;
  event stepped;

  // values that differ between the blocks that share this environment
  bit [31:0] id_value = IdValue;
  bit [11:0] rec_pop = RegRecPop;

  // completion slots in push order, each naming its descriptor
  int slot_desc[$];
  bit slot_refused[$];
  int next_slot;
  int record_base;
  int segment_first_slot;
  bit abort_hit;
  longint abort_cycle = -1;
  bit completed_tags[bit [15:0]];
  bit resolved_tags[bit [15:0]];
  gw_tb_rec_regs_t record_of_desc[int];
  bit [31:0] staged[12];
  bit staged_known;
  longint last_push_cycle;
  bit last_push_refused;
  int last_push_code;
  bit [1:0] irq_enable;
  longint irq_write_cycle;
  bit previous_irq_done;
  bit previous_irq_error;
  bit [31:0] next_free;

  function new(virtual gw_tb_apb_if apb_bus, virtual gw_tb_axi_if axi_bus,
               gw_tb_sampler sampler = null);
    gw_tb_coverage layer_coverage;
    apb_vif = apb_bus;
    axi_vif = axi_bus;
    rng = new(1);
    memory_rng = new(1);
    plan = new();
    memory = new();
    board = new();
    apb = new(apb_vif, rng);
    axi = new(axi_vif, memory, memory_rng, plan, board);
    if (sampler == null) begin
      layer_coverage = new();
      coverage = layer_coverage;
    end else begin
      coverage = sampler;
    end
    monitor = new(axi_vif, apb_vif, coverage);
  endfunction

  // per-cycle work, called at every rising edge before any update of that edge
  function void step();
    cycle++;
    gw_tb_log::cycle = cycle;
    monitor.step(cycle);
    axi.step(cycle);
    check_irq_pins();
    stepped_at = $time;
    -> stepped;
    if (cycle >= plan.timeout) begin
      gw_tb_log::info($sformatf("awvalid %0d awready %0d wvalid %0d wready %0d, %0d AW %0d W %0d B",
                                axi_vif.awvalid, axi_vif.awready, axi_vif.wvalid,
                                axi_vif.wready, monitor.aw_accepted, monitor.w_bursts_done,
                                monitor.b_done));
      gw_tb_log::error($sformatf("watchdog fired after %0d cycles", cycle));
      finish();
    end
  endfunction

  function void check_irq_pins();
    bit settled = cycle - irq_write_cycle > 3;
    if (!apb_vif.rst_n) begin
      previous_irq_done = 0;
      previous_irq_error = 0;
      return;
    end
    if (settled) begin
      if (apb_vif.irq_done && !irq_enable[0]) gw_tb_log::error("irq_done high while disabled");
      if (apb_vif.irq_error && !irq_enable[1]) gw_tb_log::error("irq_error high while disabled");
      if (!apb_vif.irq_done && previous_irq_done)
        gw_tb_log::error("irq_done fell without a write to IRQ_STATUS or IRQ_ENABLE");
      if (!apb_vif.irq_error && previous_irq_error)
        gw_tb_log::error("irq_error fell without a write to IRQ_STATUS or IRQ_ENABLE");
    end
    previous_irq_done = apb_vif.irq_done;
    previous_irq_error = apb_vif.irq_error;
  endfunction

  function void finish();
    if (gw_tb_log::errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("TEST FAILED: %s (%0d errors)", gw_tb_log::first_error, gw_tb_log::errors);
      $fatal(1, "test failed");
    end
  endfunction

  task wait_cycles(int count);
    repeat (count) @(posedge apb_vif.clk);
  endtask

  // A task that resumes on a clock edge runs before the step of that edge. Wait for the step
  // without leaving the time slot, so that a sample includes the handshakes of the edge.
  task wait_step();
    if (stepped_at != $time) @(stepped);
  endtask

  // register access
  task read(input bit [11:0] address, output bit [31:0] data);
    apb.read(address, data);
  endtask

  task write(input bit [11:0] address, input bit [31:0] data, input bit [3:0] strobe = 4'hf);
    apb.write(address, data, strobe);
    if (address == RegIrqStatus || address == RegIrqEnable) irq_write_cycle = cycle;
    if (address == RegCtrl && data[0]) board.note_abort();
    if (address == RegIrqEnable) begin
      if (strobe[0]) irq_enable = data[1:0];
    end
  endtask

  task expect_read(input bit [11:0] address, input bit [31:0] value, input string name,
                   input bit [31:0] mask = 32'hffff_ffff);
    apb.expect_read(address, value, name, mask);
  endtask

  // reset, ending with an access in the first cycle after rst_n rises
  task reset(int cycles, bit first_write = 0);
    apb.idle();
    apb_vif.rst_n <= 1'b0;
    wait_cycles(cycles);
    staged_known = 0;
    irq_enable = 0;
    slot_desc.delete();
    slot_refused.delete();
    next_slot = 0;
    board.start_segment(axi.error_addresses.size());
    apb_vif.rst_n <= 1'b1;
    gw_tb_log::info($sformatf("reset released after %0d cycles", cycles));
    if (first_write) begin
      write(RegStaging + 12'h2c, 32'h0000_5a5a);
      expect_read(RegStaging + 12'h2c, 32'h0000_5a5a, "D_TAG written in the first cycle");
      write(RegStaging + 12'h2c, 32'h0);
    end else begin
      expect_read(RegId, id_value, "ID read in the first cycle");
    end
  endtask

  function void configure_from_plusargs();
    int value;
    if ($value$plusargs("rd_min=%d", value)) plan.rd_latency_min = value;
    if ($value$plusargs("rd_max=%d", value)) plan.rd_latency_max = value;
    if ($value$plusargs("wr_min=%d", value)) plan.wr_latency_min = value;
    if ($value$plusargs("wr_max=%d", value)) plan.wr_latency_max = value;
    if ($value$plusargs("stall=%d", value)) plan.stall = value;
    if ($value$plusargs("timeout=%d", value)) plan.timeout = value;
  endfunction

  // descriptor push
  task stage(bit [31:0] words[12]);
    for (int i = 0; i < 12; i++) begin
      if (staged_known && staged[i] == words[i] && !rng.percent(10)) continue;
      write(RegStaging + 12'(4 * i), words[i]);
      staged[i] = words[i];
    end
    staged_known = 1;
  endtask

  task push_words(input bit [31:0] words[12], output bit refused, output int code);
    bit [31:0] check;
    stage(words);
    apb.push(refused);
    last_push_cycle = cycle;
    code = 0;
    if (refused) begin
      read(RegErrCheck, check);
      code = int'(check);
    end
    coverage.sample_push(words, code, pending_slots());
  endtask

  function int pending_slots();
    int count;
    for (int i = next_slot; i < slot_desc.size(); i++) if (!slot_refused[i]) count++;
    return count;
  endfunction

  // push one descriptor of the plan, retried after a pop while the queue is full
  task push_desc(int index, bit [31:0] words[12], bit refusal_expected);
    bit refused;
    int code;
    forever begin
      push_words(words, refused, code);
      last_push_refused = refused;
      last_push_code = code;
      if (!refused) begin
        slot_desc.push_back(index);
        slot_refused.push_back(0);
        return;
      end
      if (refusal_expected) return;
      if (code == 2) begin
        collect(0);
        continue;
      end
      // a layer refused because an earlier one failed stands in for its cancelled record
      if (code == 1 && record_base + slot_desc.size() < board.records.size() &&
          board.records[record_base+slot_desc.size()].cause == CauseCancelled) begin
        slot_desc.push_back(index);
        slot_refused.push_back(1);
        return;
      end
      gw_tb_log::error($sformatf("push of descriptor %0d refused with check %0d", index, code));
      return;
    end
  endtask

  // completion records
  task wait_for_irq(int limit);
    for (int i = 0; i < limit; i++) begin
      @(posedge apb_vif.clk);
      if (apb_vif.irq_done) return;
    end
  endtask

  virtual task read_record(output gw_tb_rec_regs_t record, output bit valid);
    bit [31:0] info;
    read(RegRecInfo, info);
    valid = info[31];
    if (!valid) begin
      if (info != 0) gw_tb_log::error($sformatf("REC_INFO %08h without valid", info));
      return;
    end
    record.tag = info[15:0];
    record.cause = int'(info[19:16]);
    read(RegRecSaturated, record.saturated);
    read(RegRecActive, record.active);
    read(RegRecBusy, record.busy);
    read(RegRecFirstBeat, record.first_beat);
    read(RegRecLastBeat, record.last_beat);
  endtask

  // whether every accepted layer after the head record ends with the same failure
  function bit later_slots_cancelled();
    for (int i = next_slot + 1; i < slot_desc.size(); i++) begin
      int cause;
      if (slot_refused[i]) continue;
      if (record_base + i >= board.records.size()) return 0;
      cause = board.records[record_base+i].cause;
      if (!(cause inside {CauseCancelled, CauseAbortGroup})) return 0;
    end
    return 1;
  endfunction

  virtual task check_error_state(gw_tb_rec_regs_t record);
    bit [31:0] value;
    bit [31:0] status;
    bit [31:0] layer;
    bit [31:0] address;

    // records are written after the drain, and nothing can start until ERR_STATUS is cleared
    if (later_slots_cancelled()) begin
      if (!monitor.quiet())
        gw_tb_log::error($sformatf("record %04h cause %0d with %0d reads and %0d writes outstanding",
                                   record.tag, record.cause, monitor.reads_outstanding,
                                   monitor.writes_outstanding));
      read(RegStatus, value);
      if (value[1])
        gw_tb_log::error($sformatf("STATUS %08h still draining with record %04h held", value,
                                   record.tag));
    end
    read(RegIrqStatus, value);
    if (!value[1]) gw_tb_log::error($sformatf("IRQ_STATUS.ERROR clear after cause %0d", record.cause));
    read(RegErrStatus, status);
    read(RegErrLayer, layer);
    read(RegErrAddr, address);
    board.check_error_registers(record.tag, record.cause, status, layer, address,
                                axi.error_addresses);
  endtask

  function void match_record(gw_tb_rec_regs_t record);
    gw_tb_record_t expected;
    while (next_slot < slot_desc.size() && slot_refused[next_slot]) next_slot++;
    if (next_slot >= slot_desc.size()) begin
      gw_tb_log::error($sformatf("record tag %04h cause %0d with no layer accepted", record.tag,
                                 record.cause));
      return;
    end
    record_of_desc[slot_desc[next_slot]] = record;
    coverage.sample_record(record.cause, record.saturated);
    if (record_base + next_slot >= board.records.size()) begin
      gw_tb_log::error($sformatf("unexpected record tag %04h cause %0d", record.tag, record.cause));
    end else begin
      expected = board.records[record_base+next_slot];

      if (expected.cause == CauseAbortGroup) expected.cause = abort_group_cause(record.cause);
      if (record.tag != expected.tag || record.cause != expected.cause ||
          (expected.cause == CauseOk && expected.saturated >= 0 &&
           longint'(record.saturated) != expected.saturated))
        gw_tb_log::error($sformatf(
                         "record %0d: tag %04h cause %0d saturated %0d, expected %04h %0d %0d",
                         record_base + next_slot, record.tag, record.cause, record.saturated,
                         expected.tag, expected.cause, expected.saturated));
    end
    check_record_fields(record, expected);
    resolved_tags[record.tag] = 1;
    if (record.cause == CauseOk) completed_tags[record.tag] = 1;
    next_slot++;
  endfunction

  // before an abort every layer completes, the one it hits is aborted, later ones cancelled
  virtual function int abort_group_cause(int cause);
    int expected;
    if (abort_hit) expected = CauseCancelled;
    else if (cause == CauseAbort) expected = CauseAbort;
    else expected = CauseOk;
    if (cause == CauseAbort) abort_hit = 1;
    return expected;
  endfunction

  // the saturation count of a failed layer and the record's cycle counts
  virtual function void check_record_fields(gw_tb_rec_regs_t record, gw_tb_record_t expected);
    if (expected.cause != CauseOk && expected.saturated >= 0 &&
        longint'(record.saturated) > expected.saturated)
      gw_tb_log::error($sformatf("record %04h cause %0d saturated %0d, above its full run of %0d",
                                 record.tag, record.cause, record.saturated, expected.saturated));
    if (record.cause != CauseOk && record.busy == 0 && record.saturated != 0)
      gw_tb_log::error($sformatf("record %04h cause %0d saturated %0d without a beat", record.tag,
                                 record.cause, record.saturated));
    if (record.cause == CauseOk) begin
      if (record.busy > record.active || record.busy == 0)
        gw_tb_log::error($sformatf("record %04h busy %0d against active %0d", record.tag,
                                   record.busy, record.active));
      if (record.last_beat - record.first_beat >= record.active)
        gw_tb_log::error($sformatf("record %04h beats %0d to %0d against active %0d", record.tag,
                                   record.first_beat, record.last_beat, record.active));
    end
    gw_tb_log::info($sformatf("record tag %04h cause %0d saturated %0d active %0d busy %0d",
                              record.tag, record.cause, record.saturated, record.active,
                              record.busy));
  endfunction

  // pop records, all of those owed or at least one
  task collect(bit all);
    gw_tb_rec_regs_t record;
    bit valid;
    bit armed;
    int popped;
    bit [31:0] value;
    forever begin
      if (all ? pending_slots() == 0 : popped > 0) return;
      read_record(record, valid);
      if (!valid) begin
        write(RegIrqStatus, 32'h1);
        read_record(record, valid);
        if (!valid) begin
          armed = 1;
          wait_for_irq(256);
          continue;
        end
      end else if (armed) begin
        read(RegIrqStatus, value);
        if (!value[0]) gw_tb_log::error("record held but IRQ_STATUS.DONE clear");
        if (apb_vif.irq_done != (value[0] & irq_enable[0]))
          gw_tb_log::error("irq_done differs from IRQ_STATUS.DONE and IRQ_ENABLE.DONE");
      end
      armed = 0;
      if (record.cause inside {[CauseWeightCode : CauseAbort]}) check_error_state(record);
      write(rec_pop, rng.next(), 4'(rng.next()));
      match_record(record);
      popped++;
    end
  endtask

  // wait for every owed record, then clear the error state
  virtual task wait_idle();
    bit [31:0] value;
    int polls;
    collect(1);
    do begin
      read(RegStatus, value);
      polls++;
    end while ((value[0] || value[1]) && polls < 10000);
    if (value[1:0] != 0) gw_tb_log::error($sformatf("STATUS %08h does not go idle", value));
    check_no_burst_after_abort();
    read(RegErrStatus, value);
    if (value != 0) begin
      write(RegErrStatus, 32'h3f, 4'(rng.next()));
      expect_read(RegErrStatus, 0, "ERR_STATUS after clearing");
      expect_read(RegErrLayer, 0, "ERR_LAYER after clearing ERR_STATUS");
      expect_read(RegErrAddr, 0, "ERR_ADDR after clearing ERR_STATUS");
    end
    write(RegIrqStatus, 32'h3, 4'(rng.next()));
    check_outputs_if_ok();
    abort_hit = 0;
    segment_first_slot = slot_desc.size();
    board.start_segment(axi.error_addresses.size());
  endtask

  // reset in traffic, losing every layer pushed since the last wait for idle
  virtual task reset_at(int delay);
    while (cycle < last_push_cycle + delay) @(posedge apb_vif.clk);
    if (pending_slots() > 0 || !monitor.quiet()) coverage.sample_event(3);
    gw_tb_log::info($sformatf("reset with %0d layers pending, %0d reads and %0d writes outstanding",
                              pending_slots(), monitor.reads_outstanding,
                              monitor.writes_outstanding));
    record_base += segment_first_slot;
    segment_first_slot = 0;
    abort_hit = 0;
    abort_cycle = -1;
    reset(rng.range(2, 12), rng.coin());
    write(RegIrqEnable, 32'h3);
  endtask

  // outputs of layers whose record may be OK or ABORT, checked when it was OK. Each is checked
  // when its segment is idle and then dropped, because a later segment can write it again.
  function void check_outputs_if_ok();
    gw_tb_layer_bytes_t pending[$];
    foreach (plan.outputs_if_ok[i]) begin
      gw_tb_layer_bytes_t layer_bytes = plan.outputs_if_ok[i];
      int wrong;
      if (!resolved_tags.exists(layer_bytes.tag)) pending.push_back(layer_bytes);
      if (!completed_tags.exists(layer_bytes.tag)) continue;
      foreach (layer_bytes.values[j]) begin
        bit [7:0] value = memory.read_byte(layer_bytes.address + 32'(j));
        if (value != layer_bytes.values[j]) begin
          if (wrong < 4)
            gw_tb_log::error($sformatf("byte %08h of layer %04h holds %02h, expected %02h",
                                       layer_bytes.address + 32'(j), layer_bytes.tag, value,
                                       layer_bytes.values[j]));
          wrong++;
        end
      end
    end
    plan.outputs_if_ok = pending;
  endfunction

  virtual task abort_at(int delay);
    while (cycle < last_push_cycle + delay) @(posedge apb_vif.clk);
    sample_abort();
    write(RegCtrl, 32'h1, 4'(rng.next()));
    abort_cycle = cycle;
  endtask

  // abort at the first cycle inside a write burst, or after a long wait without one
  task abort_in_burst(int delay);
    longint start;
    while (cycle < last_push_cycle + delay) @(posedge apb_vif.clk);
    start = cycle;
    while (monitor.write_beat == 0 && cycle - start < 200000) @(posedge apb_vif.clk);
    sample_abort();
    write(RegCtrl, 32'h1, 4'(rng.next()));
    abort_cycle = cycle;
  endtask

  // every accepted layer is aborted or cancelled, so no burst may start once the abort is in
  function void check_no_burst_after_abort();
    if (abort_cycle < 0) return;
    if (monitor.last_new_ar > abort_cycle + AbortCycles)
      gw_tb_log::error($sformatf("read burst started at cycle %0d after the abort at %0d",
                                 monitor.last_new_ar, abort_cycle));
    if (monitor.last_new_aw > abort_cycle + AbortCycles)
      gw_tb_log::error($sformatf("write burst started at cycle %0d after the abort at %0d",
                                 monitor.last_new_aw, abort_cycle));
    abort_cycle = -1;
  endfunction

  function void sample_abort();
    if (monitor.write_beat != 0) coverage.sample_event(2);
    else if (monitor.reads_outstanding != 0) coverage.sample_event(1);
    else if (monitor.quiet()) coverage.sample_event(pending_slots() == 0 ? 0 : 4);
  endfunction

  virtual task execute(gw_tb_plan test_plan);
    for (int i = 0; i < test_plan.actions.size(); i++) begin
      gw_tb_action_t action = test_plan.actions[i];
      bit expected = i + 1 < test_plan.actions.size() &&
          test_plan.actions[i+1].kind == ACT_EXPECT_REFUSED;
      case (action.kind)
        ACT_DESC: push_desc(action.index, action.words, expected);
        ACT_EXPECT_REFUSED: begin
          if (!last_push_refused)
            gw_tb_log::error($sformatf("push accepted, expected refusal with check %0d",
                                       action.value));
          else if (last_push_code != action.value)
            gw_tb_log::error($sformatf("push refused with check %0d, expected %0d",
                                       last_push_code, action.value));
          write(RegErrStatus, 32'h3f, 4'(rng.next()));
          write(RegIrqStatus, 32'h2, 4'(rng.next()));
        end
        ACT_ABORT_AT: abort_at(action.value);
        ACT_ABORT_IN_BURST: abort_in_burst(action.value);
        ACT_RESET_AT: reset_at(action.value);
        ACT_WAIT_IDLE: wait_idle();
        default: ;
      endcase
    end
  endtask

  // end of test: every record, a quiet bus, an idle block, the targets and the memory
  task conclude();
    bit [31:0] status;
    int polls;
    collect(1);
    while (next_slot < slot_desc.size() && slot_refused[next_slot]) next_slot++;
    if (record_base + next_slot < board.records.size())
      gw_tb_log::error($sformatf("%0d expected records never came",
                                 board.records.size() - record_base - next_slot));
    while (!(monitor.quiet() && axi.idle()) && polls < 5000) begin
      @(posedge apb_vif.clk);
      polls++;
    end
    if (!monitor.quiet()) gw_tb_log::error("AXI transactions still outstanding at the end");
    check_no_burst_after_abort();
    read(RegStatus, status);
    if (status[11:0] != 0) gw_tb_log::error($sformatf("STATUS %08h at the end", status));
    check_targets();
    board.final_check(memory);
    check_outputs_if_ok();
    gw_tb_log::info($sformatf("%0d cycles, %0d AR, %0d AW, %0d R beats, %0d W beats", cycle,
                              monitor.ar_count, monitor.aw_count, monitor.r_beats,
                              monitor.w_beats));
    gw_tb_log::info($sformatf("peak outstanding %0d reads, %0d writes",
                              monitor.reads_outstanding_peak, monitor.writes_outstanding_peak));
  endtask

  virtual function void check_targets();
    foreach (board.util_checks[i]) begin
      gw_tb_perf_t check = board.util_checks[i];
      real utilization;
      if (!record_of_desc.exists(check.first)) begin
        gw_tb_log::error($sformatf("no record for descriptor %0d", check.first));
        continue;
      end
      utilization = real'(record_of_desc[check.first].busy) /
          real'(record_of_desc[check.first].active);
      $display("PERF util_%0d %.4f", check.first, utilization);
      if (utilization < check.fraction)
        gw_tb_log::error($sformatf("utilization of descriptor %0d is %.4f, below %.4f",
                                   check.first, utilization, check.fraction));
    end
    foreach (board.gap_checks[i]) begin
      gw_tb_perf_t check = board.gap_checks[i];
      longint gap;
      if (!record_of_desc.exists(check.first) || !record_of_desc.exists(check.second)) begin
        gw_tb_log::error($sformatf("no records for descriptors %0d and %0d", check.first,
                                   check.second));
        continue;
      end
      gap = longint'($signed(record_of_desc[check.second].first_beat -
                             record_of_desc[check.first].last_beat - 32'd1));
      $display("PERF gap_%0d_%0d %0d", check.first, check.second, gap);
      if (gap > check.limit)
        gw_tb_log::error($sformatf("gap from descriptor %0d to %0d is %0d cycles, above %0d",
                                   check.first, check.second, gap, check.limit));
    end
  endfunction

  task run();
    string path;
    gw_tb_stim_reader reader;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    monitor.trace = $test$plusargs("trace");
    rng.reseed(longint'(seed));
    apb.idle();
    if ($value$plusargs("draw=%s", path)) begin
      draw(path, seed);
      finish();
      return;
    end
    if ($value$plusargs("test=%s", test_name)) begin
      plan.seed = longint'(seed);
      plan.rd_latency_min = 1;
      plan.rd_latency_max = 120;
      plan.wr_latency_min = 1;
      plan.wr_latency_max = 80;
      plan.stall = 10;
      plan.timeout = 1_000_000;
      configure_from_plusargs();
      memory_rng.reseed(plan.seed);
      next_free = 32'h1000_0000 + 32'(rng.range(0, 4095));
      gw_tb_log::info($sformatf("directed test %s seed %0d", test_name, seed));
      run_directed();
    end else begin
      if (!$value$plusargs("stim=%s", path)) path = "stim.txt";
      reader = new_reader();
      if (!reader.read(path, plan, memory, board)) finish();
      configure_from_plusargs();
      memory_rng.reseed(plan.seed);
      gw_tb_log::info($sformatf("stimulus %s: %0d descriptors, %0d records expected", path,
                                plan.descriptors, board.records.size()));
      reset(rng.range(2, 12));
      write(RegIrqEnable, 32'h3);
      execute(plan);
      conclude();
    end
    finish();
  endtask

  virtual function gw_tb_stim_reader new_reader();
    gw_tb_stim_reader reader = new();
    return reader;
  endfunction

  // constrained-random layers written out for the reference model, without running the block
  virtual function void draw(string path, int seed);
    gw_tb_rand_seq traffic = new(seed);
    int layers;
    if (!$value$plusargs("layers=%d", layers)) layers = 24;
    traffic.draw(layers);
    if (!traffic.write(path)) gw_tb_log::error($sformatf("cannot write %s", path));
    $display("DRAWN %0d layers, %0d malformed, seed %0d", traffic.layer_count,
             traffic.refused_count, seed);
  endfunction

  // directed tests without the reference model
  virtual task run_directed();
    gw_tb_directed directed = new(this);
    case (test_name)
      "regs": directed.registers();
      "push_refusals": directed.push_refusals();
      "reset_mid": directed.reset_mid_traffic();
      "abort_write": directed.abort_during_write();
      "flat": directed.flat_layers();
      "push_after_error": directed.push_after_error();
      default: gw_tb_log::error($sformatf("unknown test %s", test_name));
    endcase
  endtask
endclass
