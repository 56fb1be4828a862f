module tb_nlu_datapath;
  import gw_pkg::*;
  import gw_nlu_pkg::*;

  localparam int LAYERS = QUEUE_DEPTH;
  localparam longint ENTRY_MASK = (64'd1 << ENTRY_W) - 1;
  localparam longint SUM_MASK = (64'd1 << SUM_W) - 1;
  localparam int RESULT_LATENCY_MAX = 40;
  localparam int TIMEOUT = 100000;
  localparam int MODEL_TABLES = 8;
  localparam int POINTWISE_TABLES = 4;

  class Command;
    nlu_cmd_t cmd;
    int desc;
    int width;
    byte unsigned data[];

    function byte unsigned at(int row, int col);
      return data[row*width+col];
    endfunction
  endclass

  class Descriptor;
    int index;
    logic [LAYER_W-1:0] layer;
    bit softmax;
    logic [TSET_W-1:0] tset;
    longint entries[TABLE_ENTRIES];
    Command cmds[$];
    int beats_expected;
    int beats_seen;
    bit squashed;
    bit table_started;

    function bit retired();
      return squashed || (beats_seen == beats_expected);
    endfunction
  endclass

  class ExpectedBeat;
    int desc;
    nlu_pass_e pass;
    logic [NLU_LANES-1:0] lane_valid;
    longint entry[NLU_LANES];
    logic [NORM_W-1:0] norm[NLU_LANES];
    logic [RECIP_W-1:0] recip[NLU_LANES];
    logic row_last;
    logic cmd_last;
    nlu_cmd_t cmd;
  endclass

  // the commands of one softmax group, before they are copied into its passes
  class Group;
    Command specs[$];
    bit set;
    int slots;
  endclass

  class ExpectedSum;
    int desc;
    bit set;
    int slot;
    bit last;
    longint sum;
  endclass

  // phase settings
  class Knobs;
    int fill_gap_pct = 20;
    int cmd_gap_pct = 20;
    int table_delay_max = 200;
    int table_gap_pct = 10;
    int sum_stall_pct = 20;
    int result_latency_max = RESULT_LATENCY_MAX;
  endclass

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  gw_fill_if fill ();
  gw_nlu_cmd_if cmd_bus ();
  gw_nlu_twrite_if twrite ();
  gw_nlu_recip_if recip ();
  gw_nlu_slot_if slot_bus ();
  gw_nlu_beat_if beat ();

  gw_nlu_table u_table (
      .clk(clk),
      .rst_n(rst_n),
      .fill(fill.sink),
      .cmd(cmd_bus.dp),
      .twrite(twrite.store),
      .slot(slot_bus.table_side)
  );

  gw_nlu_reduce u_reduce (
      .clk  (clk),
      .rst_n(rst_n),
      .slot (slot_bus.reduce_side),
      .recip(recip.reduce),
      .beat (beat.source),
      .ctl  (cmd_bus.ctl)
  );

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, message);

    // A fault that breaks every beat would spend the run formatting messages, so the run ends
    // once enough errors are seen.
    if (errors >= 1000) $fatal(1, "FAIL: %0d errors", errors);
  endfunction

  // state shared by the drivers, the monitors and the model
  Descriptor descs[$];
  ExpectedBeat beat_queue[$];
  ExpectedSum sum_queue[$];
  Knobs knobs = new();
  int coverage[string];
  bit phase_abort;
  bit squash_active;
  int squash_from;
  logic [LAYERS-1:0] squash_bits;
  bit next_sset;
  int beats_total;
  int phase_first;
  logic [TABLE_SETS-1:0] set_ready_bits;
  longint first_beat_cycle;
  longint last_beat_cycle;

  function automatic int chance(int pct);
    return ($urandom_range(0, 99) < pct) ? 1 : 0;
  endfunction

  function automatic longint random_entry();
    return {$urandom, $urandom} & ENTRY_MASK;
  endfunction

  // the responder's reciprocal, any function of the sum and the slot
  function automatic logic [NORM_W-1:0] norm_of(longint sum, int slot_num);
    return NORM_W'(sum ^ (sum >> 17) ^ longint'(slot_num));
  endfunction

  function automatic logic [RECIP_W-1:0] recip_of(longint sum, int slot_num);
    return RECIP_W'((sum >> 9) ^ (sum >> 31) ^ (longint'(slot_num) << 13));
  endfunction

  // command and data generation
  function automatic Command new_command(Descriptor d, nlu_pass_e pass, int rows, int row_bytes);
    Command c = new();
    c.desc = d.index;
    c.cmd = '0;
    c.cmd.layer = d.layer;
    c.cmd.pass = pass;
    c.cmd.tset = d.tset;
    c.cmd.rows = ROWS_W'(rows);
    c.cmd.row_bytes = ROW_BYTES_W'(row_bytes);
    c.cmd.oslot = OSLOT_W'($urandom);
    c.cmd.out16 = 1'($urandom);
    c.cmd.q = Q_W'($urandom);
    c.cmd.zy = OUT_W'($urandom);
    c.width = row_bytes;
    c.data = new[rows * row_bytes];
    return c;
  endfunction

  function automatic void fill_data(Command c, int spread);
    foreach (c.data[i]) begin
      if (spread >= 256) c.data[i] = 8'($urandom);
      else c.data[i] = 8'($urandom_range(0, spread - 1) - spread / 2);
    end
  endfunction

  function automatic int pick_row_bytes(int narrow_pct, int wide_max);
    if (chance(narrow_pct)) return $urandom_range(1, 17);
    return $urandom_range(1, wide_max);
  endfunction

  // half the descriptors use a table of the model, the others random entries
  logic [ENTRY_W-1:0] model_tables[MODEL_TABLES*TABLE_ENTRIES];

  function automatic Descriptor new_descriptor(bit softmax);
    Descriptor d = new();
    int pick = softmax ? $urandom_range(
        POINTWISE_TABLES, MODEL_TABLES - 1
    ) : $urandom_range(
        0, POINTWISE_TABLES - 1
    );
    bit from_model = chance(50);
    d.index = descs.size();
    d.layer = LAYER_W'(d.index);
    d.softmax = softmax;
    d.tset = TSET_W'(d.index);
    foreach (d.entries[i]) begin
      d.entries[i] = from_model ? longint'(model_tables[pick*TABLE_ENTRIES+i]) : random_entry();
    end
    if (from_model) coverage["model_table"]++;
    descs.push_back(d);
    return d;
  endfunction

  function automatic void make_elem(int cmds_max, int rows_max, int wide_max, int narrow_pct);
    Descriptor d = new_descriptor(1'b0);
    int count = $urandom_range(1, cmds_max);
    for (int n = 0; n < count; n++) begin
      Command c = new_command(
          d, PASS_ELEM, $urandom_range(1, rows_max), pick_row_bytes(narrow_pct, wide_max)
      );
      fill_data(c, 256);
      d.cmds.push_back(c);
    end
  endfunction

  // one group: a list of specs that the MAX, SUM and OUT passes each read once
  function automatic Group make_group(Descriptor d, bit per_lane, int specs_max, int rows_max,
                                      int wide_max, int narrow_pct, int step_zero_pct);
    Group group = new();
    int   used = 0;
    int   count = $urandom_range(1, specs_max);
    for (int n = 0; n < count; n++) begin
      int rows = $urandom_range(1, rows_max);
      int row_bytes = pick_row_bytes(narrow_pct, wide_max);
      int beats = (row_bytes + NLU_LANES - 1) / NLU_LANES;
      int base;
      int step;
      int last;
      Command c = new_command(d, PASS_MAX, rows, row_bytes);
      if (per_lane) begin
        step = chance(step_zero_pct) ? 0 : NLU_LANES * $urandom_range(1, beats + 2);
        last = step * (rows - 1) + NLU_LANES * beats;
        if (last > VSLOTS) begin
          step = 0;
          last = NLU_LANES * beats;
        end
        base = NLU_LANES * $urandom_range(0, (VSLOTS - last) / NLU_LANES);
      end else begin
        step = chance(step_zero_pct) ? 0 : $urandom_range(1, 5);
        last = step * (rows - 1) + 1;
        base = $urandom_range(0, VSLOTS - last);
      end
      c.cmd.per_lane  = per_lane;
      c.cmd.slot_base = SLOT_W'(base);
      c.cmd.slot_step = (SLOT_W + 1)'(step);
      fill_data(c, chance(30) ? $urandom_range(1, 8) : 256);
      if (base + last > used) used = base + last;
      group.specs.push_back(c);
    end
    group.slots = chance(30) ? $urandom_range(used, VSLOTS) : used;
    return group;
  endfunction

  function automatic Command pass_copy(Group group, int index, nlu_pass_e pass);
    Command spec = group.specs[index];
    Command c = new();
    c.desc = spec.desc;
    c.cmd = spec.cmd;
    c.cmd.pass = pass;
    c.cmd.sset = group.set;
    c.cmd.group_first = (index == 0);
    c.cmd.group_last = (index == group.specs.size() - 1);
    c.cmd.group_slots = (SLOT_W + 1)'(group.slots);
    c.cmd.oslot = OSLOT_W'($urandom);
    c.cmd.out16 = 1'($urandom);
    c.cmd.q = Q_W'($urandom);
    c.cmd.zy = OUT_W'($urandom);
    c.width = spec.width;
    c.data = spec.data;
    return c;
  endfunction

  function automatic void push_pass(Descriptor d, Group group, nlu_pass_e pass);
    foreach (group.specs[i]) d.cmds.push_back(pass_copy(group, i, pass));
  endfunction

  function automatic int input_bytes(Command c);
    return int'(c.cmd.rows) * int'(c.cmd.row_bytes);
  endfunction

  // OUT(g - 1) beside SUM(g): the pass with fewer input bytes so far goes next, OUT on a tie
  function automatic void push_side_by_side(Descriptor d, Group out_group, Group sum_group);
    int out_next = 0;
    int sum_next = 0;
    int out_bytes = 0;
    int sum_bytes = 0;
    while (out_next < out_group.specs.size() || sum_next < sum_group.specs.size()) begin
      bit take_out = (sum_next == sum_group.specs.size())
          || (out_next < out_group.specs.size() && out_bytes <= sum_bytes);
      if (take_out) begin
        d.cmds.push_back(pass_copy(out_group, out_next, PASS_OUT));
        out_bytes += input_bytes(out_group.specs[out_next]);
        out_next++;
      end else begin
        d.cmds.push_back(pass_copy(sum_group, sum_next, PASS_SUM));
        sum_bytes += input_bytes(sum_group.specs[sum_next]);
        sum_next++;
        if (out_next > 0 && out_next < out_group.specs.size()) coverage["sum_between_out"]++;
      end
    end
  endfunction

  // MAX(0) and SUM(0), then MAX(g) ahead of OUT(g - 1) beside SUM(g), and OUT(G - 1) alone
  function automatic void push_softmax(Descriptor d, Group groups[$]);
    foreach (groups[g]) begin
      push_pass(d, groups[g], PASS_MAX);
      if (g == 0) push_pass(d, groups[g], PASS_SUM);
      else push_side_by_side(d, groups[g-1], groups[g]);
    end
    push_pass(d, groups[$], PASS_OUT);
  endfunction

  function automatic void make_softmax(bit per_lane, int groups_max, int specs_max, int rows_max,
                                       int wide_max, int narrow_pct, int step_zero_pct);
    Descriptor d = new_descriptor(1'b1);
    int count = $urandom_range(1, groups_max);
    Group groups[$];
    for (int g = 0; g < count; g++) begin
      Group group = make_group(
          d, per_lane, specs_max, rows_max, wide_max, narrow_pct, step_zero_pct
      );
      group.set = next_sset;
      next_sset = !next_sset;
      groups.push_back(group);
    end
    push_softmax(d, groups);
    coverage[per_lane?"softmax_per_lane" : "softmax_per_row"]++;
  endfunction

  // reference model, run over the commands in order
  logic [ACT_W-1:0] model_max[VSLOT_SETS][VSLOTS];
  longint model_sum[VSLOT_SETS][VSLOTS];
  logic [NORM_W-1:0] model_norm[VSLOT_SETS][VSLOTS];
  logic [RECIP_W-1:0] model_recip[VSLOT_SETS][VSLOTS];

  function automatic int lane_slot(Command c, int row, int beat_num, int lane);
    int base = int'(c.cmd.slot_base) + row * int'(c.cmd.slot_step);
    if (c.cmd.per_lane) return (base + NLU_LANES * beat_num + lane) % VSLOTS;
    return base % VSLOTS;
  endfunction

  function automatic void model_command(Descriptor d, Command c);
    int rows = int'(c.cmd.rows);
    int row_bytes = int'(c.cmd.row_bytes);
    int beats = (row_bytes + NLU_LANES - 1) / NLU_LANES;
    int set = int'(c.cmd.sset);
    if (c.cmd.pass == PASS_MAX && c.cmd.group_first) begin
      for (int s = 0; s < VSLOTS; s++) begin
        model_max[set][s] = 8'h80;
        model_sum[set][s] = 0;
      end
    end
    for (int row = 0; row < rows; row++) begin
      for (int k = 0; k < beats; k++) begin
        ExpectedBeat e = new();
        e.desc = d.index;
        e.pass = c.cmd.pass;
        e.cmd = c.cmd;
        e.row_last = (k == beats - 1);
        e.cmd_last = e.row_last && (row == rows - 1);
        for (int lane = 0; lane < NLU_LANES; lane++) begin
          int col = NLU_LANES * k + lane;
          int s = lane_slot(c, row, k, lane);
          byte unsigned x;
          byte unsigned distance;
          e.lane_valid[lane] = (col < row_bytes);
          e.entry[lane] = 0;
          e.norm[lane] = '0;
          e.recip[lane] = '0;
          if (col >= row_bytes) continue;
          x = c.at(row, col);
          distance = model_max[set][s] - x;
          case (c.cmd.pass)
            PASS_ELEM: e.entry[lane] = d.entries[x];
            PASS_MAX: begin
              if ($signed(x) > $signed(model_max[set][s])) model_max[set][s] = x;
            end
            PASS_SUM: begin
              if ($signed(x) > $signed(model_max[set][s])) $fatal(1, "model: code above maximum");
              model_sum[set][s] = (model_sum[set][s] + d.entries[distance]) & SUM_MASK;
            end
            default: begin
              e.entry[lane] = d.entries[distance];
              e.norm[lane]  = model_norm[set][s];
              e.recip[lane] = model_recip[set][s];
            end
          endcase
        end
        if (c.cmd.pass inside {PASS_ELEM, PASS_OUT}) begin
          beat_queue.push_back(e);
          d.beats_expected++;
        end else if (e.cmd_last) begin
          e.lane_valid = '0;
          beat_queue.push_back(e);
          d.beats_expected++;
        end
      end
    end
    if (c.cmd.pass == PASS_SUM && c.cmd.group_last) begin
      for (int s = 0; s < int'(c.cmd.group_slots); s++) begin
        ExpectedSum e = new();
        e.desc = d.index;
        e.set  = 1'(set);
        e.slot = s;
        e.last = (s == int'(c.cmd.group_slots) - 1);
        e.sum  = model_sum[set][s];
        sum_queue.push_back(e);
        model_norm[set][s]  = norm_of(e.sum, s);
        model_recip[set][s] = recip_of(e.sum, s);
      end
    end
  endfunction

  function automatic void model_phase(int first);
    for (int i = first; i < descs.size(); i++) begin
      foreach (descs[i].cmds[n]) model_command(descs[i], descs[i].cmds[n]);
    end
  endfunction

  // command driver: a layer is reused only once its earlier holder has retired, and the commands
  // of a descriptor follow its table fill request
  task automatic drive_commands(int first);
    for (int i = first; i < descs.size(); i++) begin
      while (!descs[i].table_started && !phase_abort && !(squash_active && i >= squash_from)) begin
        cmd_bus.valid <= 1'b0;
        @(posedge clk);
      end
      if (i - LAYERS >= first) begin
        while (!descs[i-LAYERS].retired() && !phase_abort) @(posedge clk);
      end
      foreach (descs[i].cmds[n]) begin
        if (phase_abort || (squash_active && i >= squash_from)) break;
        while (chance(
            knobs.cmd_gap_pct
        )) begin
          cmd_bus.valid <= 1'b0;
          @(posedge clk);
        end
        cmd_bus.valid <= 1'b1;
        cmd_bus.cmd   <= descs[i].cmds[n].cmd;
        do @(posedge clk); while (!cmd_bus.ready);
      end
    end
    cmd_bus.valid <= 1'b0;
  endtask

  // fill driver: words of every command in order, as gw_dma returns them
  task automatic drive_fill(int first);
    for (int i = first; i < descs.size(); i++) begin
      foreach (descs[i].cmds[n]) begin
        Command c = descs[i].cmds[n];
        int rows = int'(c.cmd.rows);
        int row_bytes = int'(c.cmd.row_bytes);
        int words = (row_bytes + WORD_BYTES - 1) / WORD_BYTES;
        for (int row = 0; row < rows; row++) begin
          for (int w = 0; w < words; w++) begin
            logic [WORD_W-1:0] data;
            if (phase_abort) begin
              fill.valid <= 1'b0;
              return;
            end
            if (squash_active && i >= squash_from && chance(50)) continue;
            for (int b = 0; b < WORD_BYTES; b++) begin
              int col = WORD_BYTES * w + b;
              data[8*b+:8] = (col < row_bytes) ? c.at(row, col) : 8'($urandom);
            end
            while (chance(
                knobs.fill_gap_pct
            )) begin
              fill.valid <= 1'b0;
              @(posedge clk);
            end
            fill.valid <= 1'b1;
            fill.data <= data;
            fill.line_end <= (w == words - 1);
            fill.req_end <= (w == words - 1) && (row == rows - 1);
            fill.layer <= c.cmd.layer;
            fill.addr <= STORE_AW'($urandom);
            do @(posedge clk); while (!fill.ready);
          end
        end
      end
    end
    fill.valid <= 1'b0;
  endtask

  // table fills: a set is refilled only after its previous descriptor retired
  task automatic drive_tables(int first);
    for (int i = first; i < descs.size(); i++) begin
      Descriptor d = descs[i];
      if (i - TABLE_SETS >= first) begin
        while (!descs[i-TABLE_SETS].retired() && !phase_abort) @(posedge clk);
      end
      if (phase_abort || (squash_active && i >= squash_from)) return;
      repeat ($urandom_range(0, knobs.table_delay_max)) @(posedge clk);
      set_ready_bits[d.tset] = 1'b0;
      twrite.set_ready <= set_ready_bits;
      @(posedge clk);
      d.table_started = 1'b1;
      for (int e = 0; e < TABLE_ENTRIES; e++) begin
        while (chance(
            knobs.table_gap_pct
        )) begin
          twrite.valid <= 1'b0;
          @(posedge clk);
        end
        twrite.valid <= 1'b1;
        twrite.tset  <= d.tset;
        twrite.index <= TABLE_IDX_W'(e);
        twrite.entry <= ENTRY_W'(d.entries[e]);
        if (e == TABLE_ENTRIES - 1) begin
          set_ready_bits[d.tset] = 1'b1;
          twrite.set_ready <= set_ready_bits;
        end
        @(posedge clk);
      end
      twrite.valid <= 1'b0;
    end
  endtask

  // beat monitor and scoreboard
  always @(posedge clk) begin
    if (rst_n && beat.valid) begin
      if (squash_active && squash_bits[beat.layer]) begin
        if (beat_queue.size() != 0 && !descs[beat_queue[0].desc].squashed) begin
          fail("beat of a squashed layer ahead of an expected beat");
        end
        coverage["squashed_beat_seen"]++;
      end else if (beat_queue.size() == 0) begin
        fail($sformatf("unexpected beat, layer %0d pass %0d", beat.layer, beat.pass));
      end else begin
        ExpectedBeat e;
        e = beat_queue.pop_front();
        check_beat(e);
        descs[e.desc].beats_seen++;
        if (beats_total == 0) first_beat_cycle = cycle;
        last_beat_cycle = cycle;
        beats_total++;
      end
    end
  end

  function automatic void check_beat(ExpectedBeat e);
    string where;
    where = $sformatf("desc %0d pass %0d", e.desc, e.pass);
    if (beat.layer != e.cmd.layer) fail({where, ": layer"});
    if (beat.pass != e.pass) fail($sformatf("%s: pass %0d", where, beat.pass));
    if (beat.lane_valid != e.lane_valid) begin
      fail($sformatf("%s: lane_valid %h, expected %h", where, beat.lane_valid, e.lane_valid));
    end
    if (beat.row_last != e.row_last) fail({where, ": row_last"});
    if (beat.cmd_last != e.cmd_last) fail({where, ": cmd_last"});
    if (e.pass inside {PASS_ELEM, PASS_OUT}) begin
      if (beat.oslot != e.cmd.oslot) fail({where, ": oslot"});
      if (beat.out16 != e.cmd.out16 || beat.q != e.cmd.q || beat.zy != e.cmd.zy) begin
        fail({where, ": output format"});
      end
    end
    for (int lane = 0; lane < NLU_LANES; lane++) begin
      if (!e.lane_valid[lane]) continue;
      if (longint'(beat.entry[lane]) != e.entry[lane]) begin
        fail($sformatf(
             "%s lane %0d: entry %h, expected %h", where, lane, beat.entry[lane], e.entry[lane]));
      end
      if (e.pass == PASS_OUT && (beat.norm[lane] != e.norm[lane] ||
                                 beat.recip[lane] != e.recip[lane])) begin
        fail($sformatf(
             "%s lane %0d: norm %h recip %h, expected %h %h",
             where,
             lane,
             beat.norm[lane],
             beat.recip[lane],
             e.norm[lane],
             e.recip[lane]
             ));
      end
    end
  endfunction

  // reciprocal responder: checks each sum and answers in order after a random latency
  typedef struct {
    longint due;
    bit set;
    int slot;
    bit last;
    longint sum;
  } result_t;

  result_t results[$];

  always @(posedge clk) begin
    if (!rst_n || cmd_bus.flush) begin
      results.delete();
    end else if (recip.sum_valid && recip.sum_ready) begin
      result_t r;
      longint  due;
      due = cycle + longint'($urandom_range(1, knobs.result_latency_max));
      if (results.size() != 0 && results[$].due > due) due = results[$].due;
      check_sum();
      r.due  = due;
      r.set  = recip.sum_set;
      r.slot = int'(recip.sum_slot);
      r.last = recip.sum_last;
      r.sum  = longint'(recip.sum);
      results.push_back(r);
    end
  end

  function automatic void check_sum();
    ExpectedSum e;
    if (sum_queue.size() == 0) begin
      if (!squash_active) fail("unexpected sum");
      return;
    end
    if (descs[sum_queue[0].desc].squashed) return;
    e = sum_queue.pop_front();
    if (recip.sum_set != e.set || int'(recip.sum_slot) != e.slot || recip.sum_last != e.last) begin
      fail($sformatf(
           "sum of set %0d slot %0d last %0d, expected set %0d slot %0d last %0d",
           recip.sum_set,
           recip.sum_slot,
           recip.sum_last,
           e.set,
           e.slot,
           e.last
           ));
    end
    if (longint'(recip.sum) != e.sum) begin
      fail($sformatf("sum of slot %0d: %h, expected %h", e.slot, recip.sum, e.sum));
    end
    coverage["sums"]++;
  endfunction

  always @(posedge clk) begin
    result_t r;
    logic answer;
    answer = rst_n && !cmd_bus.flush && results.size() != 0 && results[0].due <= cycle;
    recip.sum_ready <= !chance(knobs.sum_stall_pct);
    recip.res_valid <= answer;
    if (answer) begin
      r = results.pop_front();
      recip.res_set   <= r.set;
      recip.res_slot  <= SLOT_W'(r.slot);
      recip.res_last  <= r.last;
      recip.res_norm  <= norm_of(r.sum, r.slot);
      recip.res_recip <= recip_of(r.sum, r.slot);
    end
  end


  // sum forwarding hits, one per bank
  logic [NLU_LANES-1:0] sum_hit_ahead;

  for (genvar bank = 0; bank < NLU_LANES; bank++) begin : g_sum_hit
    assign sum_hit_ahead[bank] = u_reduce.u_sum.g_bank[bank].u_bank.low_hit_ahead;
  end

  // coverage of the hazards and stalls the datapath must handle
  always @(posedge clk) begin
    if (rst_n) begin
      if (slot_bus.valid && !slot_bus.ready) begin
        if (slot_bus.pass == PASS_OUT && !u_reduce.recip_done[slot_bus.sset]) begin
          coverage["hold_recip"]++;
        end else begin
          coverage["hold_table"]++;
        end
      end
      if (fill.valid && !fill.ready) coverage["fill_backpressure"]++;
      if (slot_bus.lookup_valid) coverage[$sformatf("lookup_set%0d", slot_bus.lookup_tset)]++;
      if (|sum_hit_ahead) coverage["sum_hit_next"]++;
      if (u_reduce.s1_valid && u_reduce.s1_info.pass == PASS_MAX &&
          (|(u_reduce.max_write_en & {NLU_LANES{u_reduce.max_write_addr == u_reduce.s1_addr}}))) begin
        coverage["max_hit_next"]++;
      end
    end
  end

  // phases
  task automatic run_phase(string name, int squash_at);
    int first = phase_first;
    int deadline;
    model_phase(first);
    phase_abort = 1'b0;
    fork
      drive_commands(first);
      drive_fill(first);
      drive_tables(first);
    join_none
    if (squash_at >= 0) begin
      squash_layers(first + squash_at);
    end
    deadline = int'(cycle) + TIMEOUT;
    while (!phase_done(first) && int'(cycle) < deadline) @(posedge clk);
    if (!phase_done(first)) begin
      fail($sformatf(
           "phase %s timed out with %0d beats and %0d sums outstanding",
           name,
           beat_queue.size(),
           sum_queue.size()
           ));

      // The drivers can wait on a ready that never comes and would hold the join below, so the
      // run ends at the watchdog instead.
      $fatal(1, "FAIL: %0d errors", errors);
    end
    phase_abort = 1'b1;
    wait fork;
    repeat (8) @(posedge clk);
    if (squash_at >= 0) end_squash();
    $display("phase %s: %0d descriptors, %0d beats so far, cycle %0d", name, descs.size() - first,
             beats_total, cycle);
    $fflush();
    phase_first = descs.size();
  endtask

  function automatic bit phase_done(int first);
    for (int i = first; i < descs.size(); i++) begin
      if (!descs[i].retired()) return 1'b0;
    end
    foreach (sum_queue[i]) begin
      if (!descs[sum_queue[i].desc].squashed) return 1'b0;
    end
    return results.size() == 0;
  endfunction

  // squash a descriptor and every later one, part way through its commands
  task automatic squash_layers(int from);
    while (descs[from].beats_seen == 0 && descs[from].cmds.size() > 1) @(posedge clk);
    repeat ($urandom_range(0, 20)) @(posedge clk);
    squash_from = from;
    for (int i = from; i < descs.size(); i++) begin
      descs[i].squashed = 1'b1;
      squash_bits[descs[i].layer] = 1'b1;
    end
    squash_active = 1'b1;
    cmd_bus.squash <= squash_bits;
    coverage["squash"]++;
  endtask

  task automatic end_squash();
    repeat ($urandom_range(4, 40)) @(posedge clk);
    cmd_bus.flush <= 1'b1;
    @(posedge clk);
    cmd_bus.flush  <= 1'b0;
    cmd_bus.squash <= '0;
    squash_bits   = '0;
    squash_active = 1'b0;
    for (int i = beat_queue.size() - 1; i >= 0; i--) begin
      if (descs[beat_queue[i].desc].squashed) beat_queue.delete(i);
    end
    for (int i = sum_queue.size() - 1; i >= 0; i--) begin
      if (descs[sum_queue[i].desc].squashed) sum_queue.delete(i);
    end
    next_sset = 1'b0;
    @(posedge clk);
    if (beat_queue.size() != 0) fail("expected beats left after the flush");
    coverage["flush"]++;
  endtask

  // a stream of long ELEM rows with nothing held runs at one beat per cycle
  task automatic run_rate();
    int beats_before = beats_total;
    longint start;
    Descriptor d = new_descriptor(1'b0);
    for (int n = 0; n < 4; n++) begin
      Command c = new_command(d, PASS_ELEM, 8, 256);
      fill_data(c, 256);
      d.cmds.push_back(c);
    end
    knobs.fill_gap_pct = 0;
    knobs.cmd_gap_pct = 0;
    knobs.table_delay_max = 0;
    knobs.table_gap_pct = 0;
    beats_total = 0;
    run_phase("rate", -1);
    if (last_beat_cycle - first_beat_cycle + 1 != longint'(beats_total)) begin
      fail($sformatf(
           "rate: %0d beats took %0d cycles", beats_total, last_beat_cycle - first_beat_cycle + 1));
    end
    beats_total += beats_before;
    knobs = new();
  endtask

  initial begin
    string required[] = '{
        "lookup_set0",
        "lookup_set1",
        "lookup_set2",
        "lookup_set3",
        "softmax_per_lane",
        "softmax_per_row",
        "hold_recip",
        "hold_table",
        "fill_backpressure",
        "sum_hit_next",
        "max_hit_next",
        "squash",
        "flush",
        "sums",
        "sum_between_out",
        "model_table"
    };
    int seed;
    string tables;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("tables=%s", tables)) $fatal(1, "FAIL: no +tables file");
    $readmemh(tables, model_tables);
    if ($isunknown(model_tables[MODEL_TABLES*TABLE_ENTRIES-1]))
      $fatal(1, "FAIL: short tables file");
    process::self().srandom(seed);

    cmd_bus.valid = 1'b0;
    cmd_bus.cmd = '0;
    cmd_bus.squash = '0;
    cmd_bus.flush = 1'b0;
    fill.valid = 1'b0;
    fill.addr = '0;
    fill.data = '0;
    fill.line_end = 1'b0;
    fill.req_end = 1'b0;
    fill.layer = '0;
    fill.err = 1'b0;
    twrite.valid = 1'b0;
    twrite.tset = '0;
    twrite.index = '0;
    twrite.entry = '0;
    set_ready_bits = '0;
    twrite.set_ready = '0;
    recip.sum_ready = 1'b0;
    recip.res_valid = 1'b0;
    recip.res_set = 1'b0;
    recip.res_slot = '0;
    recip.res_last = 1'b0;
    recip.res_norm = '0;
    recip.res_recip = '0;
    squash_bits = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // sigmoid and tanh lookups first
    for (int i = 0; i < 6; i++) make_elem(3, 4, 150, 30);
    run_phase("elem", -1);

    // softmax, per-lane and per-row, mixed with lookups
    for (int i = 0; i < 10; i++) begin
      case ($urandom_range(
          0, 2
      ))
        0: make_elem(2, 3, 100, 30);
        1: make_softmax(1'b1, 3, 3, 4, 80, 30, 30);
        default: make_softmax(1'b0, 3, 3, 6, 200, 20, 30);
      endcase
    end
    run_phase("mixed", -1);

    // narrow rows on repeated slots: every beat hits the slots of the beat before
    make_softmax(1'b1, 2, 3, 8, 16, 100, 100);
    make_softmax(1'b0, 2, 2, 4, 512, 0, 100);
    make_softmax(1'b1, 3, 2, 6, 48, 50, 100);
    run_phase("hits", -1);

    // a whole slot set per group
    begin
      Descriptor d;
      Group groups[$];
      d = new_descriptor(1'b1);
      for (int g = 0; g < 2; g++) begin
        Group   group;
        Command c;
        group = new();
        c = new_command(d, PASS_MAX, VSLOTS, 1);
        fill_data(c, 256);
        c.cmd.per_lane  = 1'b0;
        c.cmd.slot_base = '0;
        c.cmd.slot_step = (SLOT_W + 1)'(1);
        group.specs.push_back(c);
        group.set   = 1'(g);
        group.slots = VSLOTS;
        groups.push_back(group);
      end
      push_softmax(d, groups);
      next_sset = 1'b0;
      run_phase("full_set", -1);
    end

    // squash part way through, then flush and carry on
    for (int i = 0; i < 6; i++) begin
      if (i % 2 == 0) make_softmax(1'(i / 2), 2, 2, 4, 100, 30, 30);
      else make_elem(2, 3, 100, 30);
    end
    run_phase("squash", 2);
    for (int i = 0; i < 4; i++) begin
      if (i % 2 == 0) make_softmax(1'($urandom), 2, 2, 4, 100, 30, 30);
      else make_elem(2, 3, 100, 30);
    end
    run_phase("after_flush", -1);

    run_rate();

    repeat (20) @(posedge clk);
    if (beat.valid) fail("beat after the end");
    foreach (coverage[name]) $display("cover %s %0d", name, coverage[name]);
    foreach (required[i]) begin
      if (!coverage.exists(required[i])) fail($sformatf("not covered: %s", required[i]));
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS: %0d beats checked", beats_total);
    $finish;
  end

endmodule
