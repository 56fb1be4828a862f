class gw_nlu_tb_env extends gw_tb_env;
  localparam bit [11:0] RegRecCycles = 12'h088;
  localparam bit [11:0] RegRecPopNlu = 12'h08c;
  localparam bit [31:0] IdValueNlu = 32'h4757_2100;

  gw_nlu_tb_coverage nlu_coverage;
  gw_nlu_tb_perf perf;

  // records of the current abort group so far, and whether the segment's error state was read
  int group_rank;
  int group_aborted;
  bit [15:0] group_aborted_tag;
  bit group_failed;
  bit [15:0] group_failed_tag;
  int group_failed_cause;
  int group_failed_desc = -1;
  bit group_record;
  bit error_checked;

  // the cycle at whose end the last abort write took effect, the last R or B handshake, and
  // the first error burst of the segment
  longint abort_edge = -1;
  longint last_response = -1;
  int error_burst_mark;
  bit error_seen_after_abort;

  // stimulus lines of this block, and those waiting for the next wait for idle
  gw_nlu_tb_expect expect_lines;
  bit hold;
  int errors_due = -1;
  bit errors_abort_due;
  bit [31:0] err_before;
  bit [31:0] irq_before;

  // error drain as the ports show it, for the abort cover bin
  bit error_seen;
  bit abort_seen;
  bit error_draining;

  // interrupt pins in the last cycle, for their cover bins
  bit irq_done_before;
  bit irq_error_before;

  static function gw_tb_sampler new_coverage();
    gw_nlu_tb_coverage sampler = new();
    return sampler;
  endfunction

  function new(virtual gw_tb_apb_if apb_bus, virtual gw_tb_axi_if axi_bus);
    super.new(apb_bus, axi_bus, new_coverage());
    void'($cast(nlu_coverage, coverage));
    id_value = IdValueNlu;
    rec_pop = RegRecPopNlu;
    perf = new(axi_bus);
    expect_lines = new();
    begin
      gw_nlu_tb_memory checked = new(axi_vif, memory, memory_rng, plan, board);
      axi = checked;
    end
  endfunction

  virtual function gw_tb_stim_reader new_reader();
    gw_nlu_tb_stim_reader reader = new(expect_lines);
    return reader;
  endfunction

  // a read may cover only words that hold input bytes
  virtual task execute(gw_tb_plan test_plan);
    axi.read_words_check = 1;
    foreach (test_plan.actions[i]) begin
      gw_nlu_tb_desc desc = new();
      if (test_plan.actions[i].kind != ACT_DESC) continue;
      desc.unpack(test_plan.actions[i].words);
      perf.add(desc);
    end
    for (int i = 0; i < test_plan.actions.size(); i++) begin
      gw_tb_action_t action = test_plan.actions[i];
      bit expected = i + 1 < test_plan.actions.size() &&
          test_plan.actions[i+1].kind == ACT_EXPECT_REFUSED;
      case (action.kind)
        ACT_DESC: begin
          int slots = slot_refused.size();
          if (expected) begin
            read(RegErrStatus, err_before);
            read(RegIrqStatus, irq_before);
          end
          push_desc(action.index, action.words, expected);
          if (slot_refused.size() > slots && slot_refused[$])
            nlu_coverage.sample_cancel_by_refusal();
        end
        ACT_EXPECT_REFUSED: check_refusal(action.value, action.index != 0);
        ACT_ABORT_AT: abort_at(action.value);
        ACT_ABORT_IN_BURST: abort_in_burst(action.value);
        ACT_RESET_AT: reset_at(action.value);
        ACT_WAIT_IDLE: wait_idle();
        ACT_OTHER: begin
          case (action.value)
            OTHER_HOLD_RECORDS: hold = 1;
            OTHER_ERRORS: errors_due = action.index;
            default: errors_abort_due = 1;
          endcase
        end
        default: ;
      endcase
    end
    if (errors_due >= 0 || errors_abort_due) check_errors_line();
  endtask

  // A malformed push sets MALFORMED and ERROR, and checks 1 and 2 leave both as they were.
  // MALFORMED alone is cleared after it, so that an error logged meanwhile stays.
  task check_refusal(int code, bit keep);
    bit [31:0] status;
    bit [31:0] irq;
    if (!last_push_refused) begin
      gw_tb_log::error($sformatf("push accepted, expected refusal with check %0d", code));
      return;
    end
    if (last_push_code != code)
      gw_tb_log::error($sformatf("push refused with check %0d, expected %0d", last_push_code, code));
    read(RegErrStatus, status);
    read(RegIrqStatus, irq);
    if (code >= 3 && (!status[0] || !irq[1]))
      gw_tb_log::error($sformatf("ERR_STATUS %08h IRQ_STATUS %08h after malformed check %0d",
                                 status, irq, code));
    if (code < 3 && (status != err_before || irq[1] != irq_before[1]))
      gw_tb_log::error($sformatf("ERR_STATUS %08h IRQ_STATUS %08h after check %0d, %08h %08h before",
                                 status, irq, code, err_before, irq_before));
    if (!keep) write(RegErrStatus, 32'h1, 4'(rng.next()));
  endtask

  // the error registers named by an errors or errors_abort line, read once the block is idle
  task check_errors_line();
    bit [31:0] value;
    bit [31:0] status;
    bit [31:0] desc;
    bit [31:0] address;
    int polls;
    gw_nlu_tb_errors_t errors;
    collect(1);
    do begin
      read(RegStatus, value);
      polls++;
    end while ((value[0] || value[1]) && polls < 10000);
    read(RegErrStatus, status);
    read(RegErrLayer, desc);
    read(RegErrAddr, address);
    if (errors_due >= 0) begin
      bit expected;
      errors = expect_lines.errors[errors_due];
      expected = status == errors.status && desc == errors.desc;
      if (errors.either) expected |= status == errors.status_other && desc == errors.desc_other;
      if (!expected)
        gw_tb_log::error($sformatf("ERR_STATUS %02h ERR_DESC %08h, expected %02h %08h%s", status,
                                   desc, errors.status, errors.desc, errors.either ? $sformatf(
                                   " or %02h %08h", errors.status_other, errors.desc_other) : ""));
      if (!errors.any_burst && address != errors.address)
        gw_tb_log::error($sformatf("ERR_ADDR %08h, expected %08h", address, errors.address));
      if (errors.any_burst && !failing_burst(segment_desc(desc[15:0]), int'(desc[19:16]), address))
        gw_tb_log::error($sformatf("ERR_ADDR %08h is no burst of descriptor %04h %s", address,
                                   desc[15:0], "whose response matches its cause"));
    end

    // after an abort the error registers follow the records of its group
    if (errors_abort_due) begin
      bit [31:0] bus = group_failed ? 32'h1 << group_failed_cause : 32'h0;
      bit [31:0] logged = group_failed ? {12'd0, 4'(group_failed_cause), group_failed_tag} :
          group_aborted > 0 ? {12'd0, 4'(CauseAbort), group_aborted_tag} : 32'd0;
      check_abort_status(status, bus, group_aborted > 0 || (group_rank > 0 && !group_failed),
                         "after the abort");
      if (desc != logged)
        gw_tb_log::error($sformatf("ERR_DESC %08h after an abort, expected %08h", desc, logged));
      if (group_failed && !failing_burst(group_failed_desc, group_failed_cause, address))
        gw_tb_log::error($sformatf("ERR_ADDR %08h after an abort is no burst of %04h %s", address,
                                   group_failed_tag, "whose response matches its cause"));
      if (!group_failed && address != 0)
        gw_tb_log::error($sformatf("ERR_ADDR %08h after an abort without a bus error", address));
    end
    errors_due = -1;
    errors_abort_due = 0;
  endtask

  // ERR_STATUS.ABORT is set exactly when the abort found a descriptor pending. It certainly did
  // when the abort ended a record or a response came after the write, and certainly did not
  // when every record had been popped before it.
  function void check_abort_status(bit [31:0] status, bit [31:0] bus, bit ended, string where);
    bit found = ended || (abort_edge >= 0 && last_response > abort_edge);
    bit none = abort_cycle < 0;
    if (status != bus && status != (bus | 32'h20))
      gw_tb_log::error($sformatf("ERR_STATUS %02h %s, expected %02h with or without ABORT", status,
                                 where, bus));
    else if (found && !status[5])
      gw_tb_log::error($sformatf("ERR_STATUS %02h %s without ABORT, %s %0d, abort at %0d", status,
                                 where, "though a descriptor was pending, last response at",
                                 last_response, abort_edge));
    else if (none && status[5])
      gw_tb_log::error($sformatf("ERR_STATUS %02h %s, though every record was popped before it",
                                 status, where));
  endfunction

  // whether address is a burst of descriptor index that got the response of cause in this segment
  function bit failing_burst(int index, int cause, bit [31:0] address);
    bit [1:0] resp = cause == CauseDecerr ? 2'b11 : 2'b10;
    if (!(cause inside {CauseSlverr, CauseDecerr})) return 0;
    for (int i = error_burst_mark; i < perf.error_address.size(); i++)
      if (perf.error_address[i] == address && perf.error_resp[i] == resp &&
          perf.burst_of(index, address, perf.error_beats[i], perf.error_write[i]))
        return 1;
    return 0;
  endfunction

  // the accepted descriptor of this segment with the tag, or -1
  function int segment_desc(bit [15:0] tag);
    for (int i = segment_first_slot; i < slot_desc.size(); i++)
      if (!slot_refused[i] && slot_desc[i] < perf.descs.size() &&
          perf.descs[slot_desc[i]].tag == tag)
        return slot_desc[i];
    return -1;
  endfunction

  virtual function void check_targets();
    super.check_targets();
    foreach (expect_lines.beat_checks[i]) begin
      gw_nlu_tb_perf_check_t check = expect_lines.beat_checks[i];
      if (!record_of_desc.exists(check.first))
        gw_tb_log::error($sformatf("no record for descriptor %0d", check.first));
      else
        perf.check_beat_cycles(check.first, check.fraction, check.on_write,
                               longint'(record_of_desc[check.first].active), check.unlimited);
    end
    foreach (expect_lines.gap_max_checks[i])
      perf.check_gap_max(expect_lines.gap_max_checks[i].first,
                         expect_lines.gap_max_checks[i].second,
                         expect_lines.gap_max_checks[i].limit,
                         expect_lines.gap_max_checks[i].on_write);
    foreach (expect_lines.gap_min_checks[i])
      perf.check_gap_min(expect_lines.gap_min_checks[i].first,
                         expect_lines.gap_min_checks[i].second,
                         expect_lines.gap_min_checks[i].limit);
  endfunction

  function void step();
    super.step();
    perf.step(cycle);
    if (!axi_vif.rst_n) begin
      forget_drain();
      nlu_coverage.forget_abort();
      irq_done_before = 0;
      irq_error_before = 0;
      return;
    end
    nlu_coverage.bus_busy = !monitor.quiet();
    if (apb_vif.irq_done != irq_done_before)
      nlu_coverage.sample_irq(0, apb_vif.irq_done, irq_enable);
    if (apb_vif.irq_error != irq_error_before)
      nlu_coverage.sample_irq(1, apb_vif.irq_error, irq_enable);
    irq_done_before = apb_vif.irq_done;
    irq_error_before = apb_vif.irq_error;
    if ((axi_vif.rvalid && axi_vif.rready) || (axi_vif.bvalid && axi_vif.bready))
      last_response = cycle;
    if (axi_vif.rvalid && axi_vif.rready && axi_vif.rresp[1]) begin
      if (abort_edge >= 0 && !error_seen_after_abort)
        gw_tb_log::info($sformatf("error response at cycle %0d after the abort", cycle));
      error_seen_after_abort |= abort_edge >= 0;
      nlu_coverage.sample_error(0, axi_vif.rresp, perf.error_earlier);
      if (!abort_seen) error_seen = 1;
    end
    if (axi_vif.bvalid && axi_vif.bready && axi_vif.bresp[1]) begin
      if (abort_edge >= 0 && !error_seen_after_abort)
        gw_tb_log::info($sformatf("error response at cycle %0d after the abort", cycle));
      error_seen_after_abort |= abort_edge >= 0;
      nlu_coverage.sample_error(1, axi_vif.bresp, perf.error_earlier);
      if (!abort_seen) error_seen = 1;
    end
    watch_apb();
  endfunction

  // An error response with no abort before it, then a STATUS read with DRAINING, marks an error
  // drain. A STATUS read with BUSY and DRAINING clear ends it. Every abort write is sampled, with
  // a write burst open when W beats of it have passed and its last has not.
  function void watch_apb();
    if (!(apb_vif.psel && apb_vif.penable && apb_vif.pready)) return;
    if (!apb_vif.pwrite && apb_vif.paddr[11:2] == RegStatus[11:2]) begin
      if (apb_vif.prdata[1:0] == 0) forget_drain();
      else if (error_seen && apb_vif.prdata[1]) error_draining = 1;
    end
    if (apb_vif.pwrite && apb_vif.paddr[11:2] == RegCtrl[11:2] && apb_vif.pwdata[0]) begin
      nlu_coverage.sample_abort_write(error_draining, monitor.write_beat != 0);
      abort_seen = 1;
      abort_edge = cycle;
      gw_tb_log::info($sformatf("abort takes effect at cycle %0d, last response at %0d", cycle,
                                last_response));
    end
  endfunction

  function void forget_drain();
    error_seen = 0;
    abort_seen = 0;
    error_draining = 0;
  endfunction

  virtual task read_record(output gw_tb_rec_regs_t record, output bit valid);
    bit [31:0] info;
    read(RegRecInfo, info);
    valid = info[31];
    record = '{default: 0};
    if (!valid) begin
      if (info != 0) gw_tb_log::error($sformatf("REC_INFO %08h without valid", info));
      return;
    end
    if (info[30:20] != 0) gw_tb_log::error($sformatf("REC_INFO %08h has reserved bits set", info));
    record.tag = info[15:0];
    record.cause = int'(info[19:16]);
    read(RegRecSaturated, record.saturated);
    read(RegRecCycles, record.active);
  endtask

  // the specification leaves the count of a failed descriptor open, except for CANCELLED
  virtual function void check_record_fields(gw_tb_rec_regs_t record, gw_tb_record_t expected);
    if (!group_record && record.cause != CauseOk && expected.saturated >= 0 &&
        longint'(record.saturated) != expected.saturated)
      gw_tb_log::error($sformatf("record %04h cause %0d saturated %0d, expected %0d", record.tag,
                                 record.cause, record.saturated, expected.saturated));
    group_record = 0;
    if (record.cause == CauseCancelled && record.saturated != 0)
      gw_tb_log::error($sformatf("CANCELLED record %04h with saturation count %0d", record.tag,
                                 record.saturated));
    if (record.cause == CauseOk && record.active == 0)
      gw_tb_log::error($sformatf("record %04h with REC_CYCLES zero", record.tag));
    if (!(record.cause inside {CauseOk, CauseSlverr, CauseDecerr, CauseAbort, CauseCancelled}))
      gw_tb_log::error($sformatf("record %04h with cause %0d", record.tag, record.cause));
    if (next_slot < slot_desc.size() && slot_desc[next_slot] < perf.descs.size())
      nlu_coverage.sample_record_func(record.cause, perf.descs[slot_desc[next_slot]].func);
    gw_tb_log::info($sformatf("record tag %04h cause %0d saturated %0d cycles %0d", record.tag,
                              record.cause, record.saturated, record.active));
  endfunction

  // A record line that allows several causes. The records of an abort group read as OK,
  // ABORTED, at most one failing descriptor with a cause of its own error ranges, and CANCELLED,
  // in that order. An OK record is written no later than the cycle after the abort took effect,
  // so its descriptor's last response came by then.
  virtual function int abort_group_cause(int cause);
    int index = record_base + next_slot;
    int desc_index = slot_desc[next_slot];
    bit [15:0] tag = board.records[index].tag;
    gw_nlu_tb_open_t open = '{in_group: 1, ok_allowed: 1, causes: 8'd0};
    longint last;
    int rank;
    if (expect_lines.open_records.exists(index)) open = expect_lines.open_records[index];
    if (!open.in_group) begin
      if (cause inside {[0 : 7]} && open.causes[cause]) return cause;
      for (int i = 0; i < 8; i++) if (open.causes[i]) return i;
    end
    group_record = 1;
    rank = cause == CauseOk ? 0 : cause == CauseAbort ? 1 :
        cause inside {CauseSlverr, CauseDecerr} ? 2 : cause == CauseCancelled ? 3 : -1;
    if (rank < 0) return CauseAbort;
    if (rank < group_rank || (rank == 2 && group_failed)) begin
      gw_tb_log::error($sformatf("record %04h cause %0d after a record that %s", tag, cause,
                                 "ends its abort group further"));
      return cause;
    end
    if (rank == 0 && !open.ok_allowed)
      gw_tb_log::error($sformatf("record %04h OK, but it or a descriptor ahead %s", tag,
                                 "meets an error range"));
    if (rank == 2 && !open.causes[cause])
      gw_tb_log::error($sformatf("record %04h cause %0d, which no error range of it gives", tag,
                                 cause));

    last = desc_index < perf.last_b.size() ? perf.last_b[desc_index] : -1;
    if (desc_index < perf.last_r.size() && perf.last_r[desc_index] > last)
      last = perf.last_r[desc_index];
    if (rank == 0 && abort_edge >= 0 && last > abort_edge + 1)
      gw_tb_log::error($sformatf("record %04h OK with a response at cycle %0d, %s %0d", tag, last,
                                 "later than the cycle after the abort that took effect at",
                                 abort_edge));

    // a descriptor that issued a read before the abort took effect had started
    if (cause == CauseCancelled && !group_failed && abort_cycle >= 0 &&
        started_before(desc_index, abort_cycle))
      gw_tb_log::error($sformatf("descriptor %0d read from cycle %0d, before the abort at %0d, %s",
                                 desc_index, perf.first_ar[desc_index], abort_cycle,
                                 "and got CANCELLED instead of ABORTED"));
    if (cause == CauseAbort) begin
      if (group_aborted == 0) group_aborted_tag = tag;
      group_aborted++;
      nlu_coverage.sample_aborted(group_aborted);
    end
    if (rank == 2) begin
      group_failed = 1;
      group_failed_tag = tag;
      group_failed_cause = cause;
      group_failed_desc = desc_index;
      gw_tb_log::info($sformatf("record %04h of the abort group failed with cause %0d", tag,
                                cause));
    end
    group_rank = rank == 2 ? 3 : rank;
    abort_hit = rank > 0;
    return cause;
  endfunction

  function void forget_group();
    group_rank = 0;
    group_aborted = 0;
    group_failed = 0;
    group_failed_desc = -1;
    abort_edge = -1;
    error_seen_after_abort = 0;
    error_burst_mark = perf.error_address.size();
  endfunction

  function bit started_before(int index, longint limit);
    return index < perf.first_ar.size() && perf.first_ar[index] >= 0 &&
        perf.first_ar[index] < limit;
  endfunction

  // At the first SLVERR or DECERR record of a segment the error registers log it, with the
  // address of one of its bursts whose response matches its cause.
  virtual task check_error_state(gw_tb_rec_regs_t record);
    bit [31:0] value;
    bit [31:0] status;
    bit [31:0] logged;
    bit [31:0] address;
    bit [31:0] extra;
    int slot = next_slot;
    if (error_checked || !(record.cause inside {CauseSlverr, CauseDecerr})) return;
    error_checked = 1;
    while (slot < slot_desc.size() && slot_refused[slot]) slot++;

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
    if (!value[1])
      gw_tb_log::error($sformatf("IRQ_STATUS.ERROR clear after cause %0d", record.cause));
    read(RegErrStatus, status);
    read(RegErrLayer, logged);
    read(RegErrAddr, address);

    // an abort written in the segment can add its own bit
    extra = status & ~(32'h1 << record.cause);
    if (!status[record.cause])
      gw_tb_log::error($sformatf("ERR_STATUS %02h lacks the bit of cause %0d", status,
                                 record.cause));
    if (extra != 0 && !(board.segment_abort && extra == 32'h20))
      gw_tb_log::error($sformatf("ERR_STATUS %02h after cause %0d, bits %02h are not its own",
                                 status, record.cause, extra));
    if (logged != {12'd0, 4'(record.cause), record.tag})
      gw_tb_log::error($sformatf("ERR_DESC %08h, expected tag %04h cause %0d", logged, record.tag,
                                 record.cause));
    if (board.error_bursts_expected.size() > 0) begin
      int count = board.error_bursts_expected.pop_front();
      if (axi.error_addresses.size() - board.error_mark != count)
        gw_tb_log::error($sformatf("%0d bursts got an error response, the case expects %0d",
                                   axi.error_addresses.size() - board.error_mark, count));
    end
    if (slot >= slot_desc.size() || !failing_burst(slot_desc[slot], record.cause, address))
      gw_tb_log::error($sformatf("ERR_ADDR %08h is no burst of %04h whose response is cause %0d",
                                 address, record.tag, record.cause));
  endtask

  virtual task wait_idle();
    bit [31:0] value;
    int polls;
    if (hold) begin
      do begin
        read(RegStatus, value);
        polls++;
      end while (value[7:4] != 0 && polls < 20000);
      if (value[7:4] != 0) gw_tb_log::error($sformatf("STATUS %08h keeps descriptors pending", value));
      hold = 0;
    end
    if (errors_due >= 0 || errors_abort_due) check_errors_line();
    super.wait_idle();
    nlu_coverage.sample_abort_end();
    nlu_coverage.sample_segment_end();
    error_checked = 0;
    forget_group();
  endtask

  virtual task reset_at(int delay);
    super.reset_at(delay);
    error_checked = 0;
    forget_group();
    hold = 0;
    errors_due = -1;
    errors_abort_due = 0;
  endtask

  // an abort with nothing pending does nothing, so later descriptors may start bursts
  virtual task abort_at(int delay);
    while (cycle < last_push_cycle + delay) @(posedge apb_vif.clk);
    sample_abort();
    write(RegCtrl, 32'h1, 4'(rng.next()));
    abort_cycle = pending_slots() > 0 ? cycle : -1;
  endtask

  virtual function void draw(string path, int seed);
    gw_nlu_tb_rand_seq traffic = new(seed);
    int count;
    if (!$value$plusargs("layers=%d", count)) count = 16;
    traffic.draw(count);
    if (!traffic.write(path)) gw_tb_log::error($sformatf("cannot write %s", path));
    $display("DRAWN %0d descriptors, %0d malformed, seed %0d", traffic.desc_count,
             traffic.refused_count, seed);
  endfunction

  virtual task run_directed();
    gw_nlu_tb_directed directed = new(this);
    directed.run(test_name);
  endtask
endclass
