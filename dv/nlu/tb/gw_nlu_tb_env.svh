class gw_nlu_tb_env extends gw_tb_env;
  localparam bit [11:0] RegRecCycles = 12'h088;
  localparam bit [11:0] RegRecPopNlu = 12'h08c;
  localparam bit [31:0] IdValueNlu = 32'h4757_2100;

  gw_nlu_tb_coverage nlu_coverage;
  gw_nlu_tb_perf perf;

  // records of the current abort group so far, and whether the segment's error state was read
  int group_cause;
  int group_aborted;
  bit error_checked;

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
  endfunction

  function void step();
    super.step();
    perf.step(cycle);
    if (!axi_vif.rst_n) return;
    if (axi_vif.rvalid && axi_vif.rready && axi_vif.rresp[1])
      nlu_coverage.sample_error(0, axi_vif.rresp);
    if (axi_vif.bvalid && axi_vif.bready && axi_vif.bresp[1])
      nlu_coverage.sample_error(1, axi_vif.bresp);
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
    if (!abort_hit) begin
      group_cause = CauseOk;
      group_aborted = 0;
    end
    rank_of_group = group_cause == CauseOk ? 0 : group_cause == CauseAbort ? 1 : 2;
    rank = cause == CauseOk ? 0 : cause == CauseAbort ? 1 : cause == CauseCancelled ? 2 : -1;
    if (rank < rank_of_group) return group_cause;
    group_cause = cause;
    if (cause == CauseAbort) begin
      group_aborted++;
      nlu_coverage.sample_aborted(group_aborted);
    end
    abort_hit = cause != CauseOk;
    return cause;
  endfunction

  // ERR_DESC names the first descriptor that an error or abort ended
  virtual task check_error_state(gw_tb_rec_regs_t record);
    if (error_checked) return;
    error_checked = 1;
    super.check_error_state(record);
  endtask

  virtual task wait_idle();
    super.wait_idle();
    error_checked = 0;
  endtask

  virtual task reset_at(int delay);
    super.reset_at(delay);
    error_checked = 0;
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
