class gw_nlu_tb_env extends gw_tb_env;
  localparam bit [11:0] RegRecCycles = 12'h088;
  localparam bit [11:0] RegRecPopNlu = 12'h08c;
  localparam bit [31:0] IdValueNlu = 32'h4757_2100;

  gw_nlu_tb_coverage nlu_coverage;
  gw_nlu_tb_perf perf;

  // records of the current abort group so far, and whether the segment's error state was read
  int group_cause;
  int group_aborted;
  bit group_record;
  bit [15:0] group_first_tag;
  int group_first_cause;
  bit error_checked;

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
          if (expected) begin
            read(RegErrStatus, err_before);
            read(RegIrqStatus, irq_before);
          end
          push_desc(action.index, action.words, expected);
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
      bit [31:0] bursts[$];
      errors = expect_lines.errors[errors_due];
      for (int i = board.error_mark; i < axi.error_addresses.size(); i++)
        bursts.push_back(axi.error_addresses[i]);
      if (status != errors.status || desc != errors.desc)
        gw_tb_log::error($sformatf("ERR_STATUS %02h ERR_DESC %08h, expected %02h %08h", status,
                                   desc, errors.status, errors.desc));
      if (!errors.any_burst && address != errors.address)
        gw_tb_log::error($sformatf("ERR_ADDR %08h, expected %08h", address, errors.address));
      if (errors.any_burst && !(address inside {bursts}))
        gw_tb_log::error($sformatf("ERR_ADDR %08h is no burst that got an error response", address));
      if (errors.any_burst && bursts.size() == 1 && address != bursts[0])
        gw_tb_log::error($sformatf("ERR_ADDR %08h, the only error burst is at %08h", address,
                                   bursts[0]));
    end
    if (errors_abort_due) begin
      bit ended = abort_hit && group_first_cause != CauseOk;
      bit [31:0] logged = ended && group_first_cause == CauseAbort ?
          {12'd0, 4'(CauseAbort), group_first_tag} : 32'd0;
      if (status != (ended ? 32'h20 : 32'h0) || desc != logged || address != 0)
        gw_tb_log::error($sformatf("ERR_STATUS %02h ERR_DESC %08h ERR_ADDR %08h after an abort, %s",
                                   status, desc, address, $sformatf(
                                   "expected %02h %08h 0", ended ? 32'h20 : 32'h0, logged)));
    end
    errors_due = -1;
    errors_abort_due = 0;
  endtask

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
      return;
    end
    if (axi_vif.rvalid && axi_vif.rready && axi_vif.rresp[1]) begin
      nlu_coverage.sample_error(0, axi_vif.rresp);
      if (!abort_seen) error_seen = 1;
    end
    if (axi_vif.bvalid && axi_vif.bready && axi_vif.bresp[1]) begin
      nlu_coverage.sample_error(1, axi_vif.bresp);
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
    gw_tb_log::info($sformatf("record tag %04h cause %0d saturated %0d cycles %0d", record.tag,
                              record.cause, record.saturated, record.active));
  endfunction

  // An abort ends the descriptors that had started with ABORTED and the others with CANCELLED,
  // and several can run at once, so a group reads as OK, ABORTED and CANCELLED records in order.
  virtual function int abort_group_cause(int cause);
    int rank_of_group;
    int rank;
    group_record = 1;
    if (!abort_hit) begin
      group_cause = CauseOk;
      group_aborted = 0;
      group_first_cause = CauseOk;
    end
    if (group_first_cause == CauseOk && cause != CauseOk) begin
      group_first_cause = cause;
      group_first_tag = board.records[record_base + next_slot].tag;
    end
    rank_of_group = group_cause == CauseOk ? 0 : group_cause == CauseAbort ? 1 : 2;
    rank = cause == CauseOk ? 0 : cause == CauseAbort ? 1 : cause == CauseCancelled ? 2 : -1;
    if (rank < rank_of_group) return group_cause;

    // a descriptor that issued a read before the abort took effect had started
    if (cause == CauseCancelled && abort_cycle >= 0 && started_before(slot_desc[next_slot], abort_cycle))
      gw_tb_log::error($sformatf("descriptor %0d read from cycle %0d, before the abort at %0d, %s",
                                 slot_desc[next_slot], perf.first_ar[slot_desc[next_slot]],
                                 abort_cycle, "and got CANCELLED instead of ABORTED"));
    group_cause = cause;
    if (cause == CauseAbort) begin
      group_aborted++;
      nlu_coverage.sample_aborted(group_aborted);
    end
    abort_hit = cause != CauseOk;
    return cause;
  endfunction

  function bit started_before(int index, longint limit);
    return index < perf.first_ar.size() && perf.first_ar[index] >= 0 &&
        perf.first_ar[index] < limit;
  endfunction

  // ERR_DESC names the earliest descriptor with SLVERR or DECERR, and errors_abort lines check
  // the registers after an abort
  virtual task check_error_state(gw_tb_rec_regs_t record);
    if (error_checked || !(record.cause inside {CauseSlverr, CauseDecerr})) return;
    error_checked = 1;
    super.check_error_state(record);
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
    error_checked = 0;
  endtask

  virtual task reset_at(int delay);
    super.reset_at(delay);
    error_checked = 0;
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
