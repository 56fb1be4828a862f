module tb_nlu_out;
  import gw_pkg::*;
  import gw_nlu_pkg::*;

  localparam int BANK_W = OBUF_AW - OBUF_LAW;
  localparam int ROW_BYTES_MAX = OSLOT_BYTES;
  localparam int WATCHDOG = 200000;
  localparam longint EXP_ONE = 64'sd1 << EXP_FRAC;
  localparam int ROWS_MAX = OSLOT_WORDS;

  typedef struct {
    nlu_pass_e pass;
    logic [LAYER_W-1:0] layer;
    logic [OSLOT_W-1:0] oslot;
    logic out16;
    int q;
    int zy;
    int rows;
    int row_bytes;
    int words;
    int saturated;
  } cmd_t;

  typedef struct {
    logic [LAYER_W-1:0] layer;
    nlu_pass_e pass;
    int saturated;
    logic data;
    logic [OSLOT_W-1:0] oslot;
    int words;
  } retire_t;

  typedef struct {
    logic [OSLOT_W-1:0] oslot;
    int word;
    logic last;
  } read_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  gw_nlu_beat_if beat ();
  gw_obuf_rd_if obuf ();
  gw_nlu_retire_if retire ();
  gw_nlu_cmd_if ctl ();

  gw_nlu_out u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .beat(beat.sink),
      .obuf(obuf.post),
      .retire(retire.out),
      .ctl(ctl.ctl)
  );

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // scoreboard state
  logic [7:0] exp_byte[OSLOTS][OSLOT_WORDS][WORD_BYTES];
  logic exp_mask[OSLOTS][OSLOT_WORDS][WORD_BYTES];
  logic slot_busy[OSLOTS];
  retire_t retire_queue[$];
  retire_t job_queue[$];
  read_t read_queue[$];
  int job_word = 0;
  int read_rate = 70;
  int coverage[string];
  int retired = 0;
  int words_checked = 0;
  logic [QUEUE_DEPTH-1:0] squashed = '0;
  logic [LAYER_W-1:0] layer = '0;

  task automatic fail(string message);
    $display("ERROR at cycle %0d: %s", cycle, message);
    errors++;
  endtask

  function automatic int bitlen(longint value);
    int n = 0;
    while (value > 0) begin
      n++;
      value = value >> 1;
    end
    return n;
  endfunction

  // the ratio of the specification, from the numerator and the denominator
  function automatic void ratio_ref(longint num, longint den, int q, int zy, logic out16,
                                    output int norm, output longint recip, output int y,
                                    output logic sat);
    longint mant;
    longint a;
    longint product;
    longint r;
    longint v;
    longint lower = out16 ? -32768 : -128;
    longint upper = out16 ? 32767 : 127;
    norm = ((bitlen(den) > 37) ? bitlen(den) : 37) - MANT_W;
    mant = den >> norm;
    recip = (64'sd1 << RECIP_SHIFT) / mant;
    a = num >> (norm - RATIO_GUARD);
    product = a * recip;
    r = (product + (64'sd1 << (49 - q))) >> (50 - q);
    v = r + longint'(zy);
    sat = (v < lower) || (v > upper);
    if (v < lower) v = lower;
    if (v > upper) v = upper;
    y = int'(v);
  endfunction

  function automatic int words_of(int row_bytes, logic out16);
    return out16 ? (row_bytes + 15) / 16 : (row_bytes + 31) / 32;
  endfunction

  // commands
  function automatic int pick_row_bytes(logic out16);
    int limit = out16 ? ROW_BYTES_MAX / 2 : ROW_BYTES_MAX;
    case ($urandom_range(
        0, 9
    ))
      0: return $urandom_range(1, 16);
      1: return 32 * $urandom_range(1, 4) + $urandom_range(1, 16);
      2: return 16 * $urandom_range(1, 8);
      3: return limit;
      4: return limit - $urandom_range(0, 40);
      5: return $urandom_range(1, limit);
      default: return $urandom_range(1, 200);
    endcase
  endfunction

  function automatic cmd_t make_cmd(nlu_pass_e pass);
    cmd_t c;
    int   max_rows;
    c.pass = pass;
    c.layer = layer;
    c.oslot = '0;
    c.out16 = 1'($urandom);
    c.q = (c.out16 || $urandom_range(0, 3) == 0) ? $urandom_range(0, Q_MAX) : $urandom_range(0, 8);
    if (c.out16) begin
      c.zy = $urandom_range(0, 3) == 0 ? 32767 - int'($urandom_range(0, 40000)) :
          int'($urandom_range(0, 65535)) - 32768;
    end else begin
      c.zy = $urandom_range(0, 3) == 0 ? 127 - int'($urandom_range(0, 20)) :
          int'($urandom_range(0, 255)) - 128;
    end
    c.row_bytes = pick_row_bytes(c.out16);
    max_rows = OSLOT_WORDS / words_of(c.row_bytes, c.out16);
    if (max_rows > ROWS_MAX) max_rows = ROWS_MAX;
    c.rows = ($urandom_range(0, 4) == 0) ? max_rows :
        $urandom_range(1, max_rows < 6 ? max_rows : 6);
    c.words = c.rows * words_of(c.row_bytes, c.out16);
    c.saturated = 0;
    return c;
  endfunction

  // one lane of an OUT beat, with the numerator and sum of a softmax vector
  task automatic make_out_lane(
      input cmd_t c, output logic [ENTRY_W-1:0] entry, output logic [NORM_W-1:0] norm_field,
      output logic [RECIP_W-1:0] recip_field, output int y, output logic sat);
    int len = $urandom_range(37, SUM_W);
    longint den;
    longint num;
    longint recip;
    int norm;
    case ($urandom_range(
        0, 5
    ))
      0: den = EXP_ONE;
      1: den = (64'sd1 << len) - 1;
      default: den = (64'sd1 << (len - 1)) | (({$urandom, $urandom}) & ((64'sd1 << (len - 1)) - 1));
    endcase
    case ($urandom_range(
        0, 5
    ))
      0: num = EXP_ONE;
      1: num = 0;
      2: num = den < EXP_ONE ? den : EXP_ONE;
      3: num = ({$urandom, $urandom} & (EXP_ONE - 1)) >> $urandom_range(0, 36);
      default: num = {$urandom, $urandom} & (EXP_ONE - 1);
    endcase
    ratio_ref(num, den, c.q, c.zy, c.out16, norm, recip, y, sat);
    entry = ENTRY_W'(num);
    norm_field = NORM_W'(norm);
    recip_field = RECIP_W'(recip);
    if (num == EXP_ONE && den == EXP_ONE) coverage["ratio_one"]++;
  endtask

  task automatic idle_beat();
    beat.valid <= 1'b0;
    beat.lane_valid <= NLU_LANES'($urandom);
    beat.entry <= {NLU_LANES{{$urandom, 5'($urandom)}}};
    beat.cmd_last <= 1'($urandom);
    beat.row_last <= 1'($urandom);
  endtask

  int gap_rate = 10;

  task automatic gap();
    while ($urandom_range(
        0, 99
    ) < gap_rate) begin
      @(posedge clk);
      idle_beat();
    end
  endtask

  task automatic take_slot(inout cmd_t c);
    int wait_cycles = 0;
    int candidates[$];
    forever begin
      candidates.delete();
      for (int s = 0; s < OSLOTS; s++) begin
        if (!slot_busy[s]) candidates.push_back(s);
      end
      if (candidates.size() != 0) break;
      @(posedge clk);
      idle_beat();
      wait_cycles++;
      if (wait_cycles > WATCHDOG) begin
        fail("no output slot came free");
        $finish;
      end
    end
    c.oslot = OSLOT_W'(candidates[$urandom_range(0, candidates.size()-1)]);
    slot_busy[c.oslot] = 1'b1;
    for (int w = 0; w < OSLOT_WORDS; w++) begin
      for (int b = 0; b < WORD_BYTES; b++) begin
        exp_mask[c.oslot][w][b] = 1'b0;
      end
    end
    begin
      int busy = 0;
      for (int s = 0; s < OSLOTS; s++) busy += slot_busy[s];
      if (busy == OSLOTS) coverage["all_slots_busy"]++;
    end
  endtask

  // drives one command, stopping after stop_beats beats when that is not negative, and leaves
  // the expected words and retirements alone for beats that the unit must drop
  task automatic drive_cmd(input cmd_t c, input int stop_beats, input logic record,
                           output logic finished);
    int   beats_done = 0;
    int   word_base = 0;
    logic data = (c.pass == PASS_ELEM) || (c.pass == PASS_OUT);
    finished = 1'b0;
    if (!data) begin
      gap();
      if (stop_beats == 0) return;
      @(posedge clk);
      idle_beat();
      beat.valid <= 1'b1;
      beat.layer <= c.layer;
      beat.pass <= c.pass;
      beat.lane_valid <= '0;
      beat.cmd_last <= 1'b1;
      beat.oslot <= OSLOT_W'($urandom);
      beat.out16 <= 1'($urandom);
      if (record) retire_queue.push_back('{c.layer, c.pass, 0, 1'b0, '0, 0});
      finished = 1'b1;
      return;
    end
    for (int row = 0; row < c.rows; row++) begin
      int beats = (c.row_bytes + NLU_LANES - 1) / NLU_LANES;
      for (int k = 0; k < beats; k++) begin
        logic [NLU_LANES-1:0] lanes;
        logic [NLU_LANES-1:0][ENTRY_W-1:0] entry;
        logic [NLU_LANES-1:0][NORM_W-1:0] norm;
        logic [NLU_LANES-1:0][RECIP_W-1:0] recip;
        logic last_row = (row == c.rows - 1);
        logic last_beat = (k == beats - 1);
        gap();
        if (stop_beats >= 0 && beats_done == stop_beats) return;
        for (int j = 0; j < NLU_LANES; j++) begin
          int   x = NLU_LANES * k + j;
          int   y;
          logic sat;
          entry[j] = {$urandom, 5'($urandom)};
          norm[j]  = NORM_W'($urandom);
          recip[j] = RECIP_W'($urandom);
          lanes[j] = (x < c.row_bytes);
          if (!lanes[j]) continue;
          if (c.pass == PASS_ELEM) begin
            y   = int'($signed(entry[j][OUT_W-1:0]));
            sat = entry[j][ENTRY_SAT_BIT];
          end else begin
            make_out_lane(c, entry[j], norm[j], recip[j], y, sat);
          end
          c.saturated += sat;
          if (!record) continue;
          if (c.out16) begin
            exp_byte[c.oslot][word_base+x/16][2*(x%16)]   = 8'(y);
            exp_byte[c.oslot][word_base+x/16][2*(x%16)+1] = 8'(y >> 8);
            exp_mask[c.oslot][word_base+x/16][2*(x%16)]   = 1'b1;
            exp_mask[c.oslot][word_base+x/16][2*(x%16)+1] = 1'b1;
          end else begin
            exp_byte[c.oslot][word_base+x/32][x%32] = 8'(y);
            exp_mask[c.oslot][word_base+x/32][x%32] = 1'b1;
          end
        end
        @(posedge clk);
        beat.valid <= 1'b1;
        beat.layer <= c.layer;
        beat.pass <= c.pass;
        beat.lane_valid <= lanes;
        beat.entry <= entry;
        beat.norm <= norm;
        beat.recip <= recip;
        beat.row_last <= last_beat;
        beat.cmd_last <= last_beat && last_row;
        beat.oslot <= c.oslot;
        beat.out16 <= c.out16;
        beat.q <= Q_W'(c.q);
        beat.zy <= OUT_W'(c.zy);
        beats_done++;
      end
      word_base += words_of(c.row_bytes, c.out16);
    end
    finished = 1'b1;
    if (!record) return;
    retire_queue.push_back('{c.layer, c.pass, c.saturated, 1'b1, c.oslot, c.words});
    if (c.out16) coverage["out16"]++;
    else coverage["out8"]++;
    if (!c.out16 && ((c.row_bytes - 1) % 32) < 16) coverage["row_ends_low"]++;
    if (!c.out16 && ((c.row_bytes - 1) % 32) >= 16) coverage["row_ends_high"]++;
    if (c.row_bytes % 2 == 1) coverage["odd_row"]++;
    if (c.words == OSLOT_WORDS) coverage["full_slot"]++;
    if (c.saturated > 0) coverage["saturated"]++;
    if (c.pass == PASS_OUT) coverage["out_cmd"]++;
    else coverage["elem_cmd"]++;
  endtask

  function automatic nlu_pass_e pick_pass();
    case ($urandom_range(
        0, 9
    ))
      0: return PASS_MAX;
      1: return PASS_SUM;
      2, 3, 4, 5: return PASS_OUT;
      default: return PASS_ELEM;
    endcase
  endfunction

  // a run of descriptors, each a few commands of one layer
  task automatic run_commands(int count);
    int left = 0;
    for (int n = 0; n < count; n++) begin
      cmd_t c;
      logic finished;
      if (left == 0) begin
        layer = layer + 1'b1;
        left  = $urandom_range(1, 6);
      end
      left--;
      c = make_cmd(pick_pass());
      if ((c.pass == PASS_ELEM) || (c.pass == PASS_OUT)) take_slot(c);
      drive_cmd(c, -1, 1'b1, finished);
    end
    @(posedge clk);
    idle_beat();
  endtask

  // a command cut short by a squash after some of its beats were packed
  always @(posedge clk) begin
    if (rst_n && u_dut.abandon) coverage["abandon"]++;
  end

  // retirements and buffer reads
  always @(posedge clk) begin
    if (rst_n && retire.valid) begin
      logic matched;
      retire_t head;
      matched = 1'b0;
      while (retire_queue.size() != 0) begin
        head = retire_queue.pop_front();
        if (retire.layer == head.layer && retire.pass == head.pass
            && int'(retire.saturated) == head.saturated) begin
          matched = 1'b1;
          retired++;
          if (head.data) job_queue.push_back(head);
          if (squashed[head.layer]) coverage["squashed_retired"]++;
          break;
        end
        if (!squashed[head.layer]) begin
          fail($sformatf(
               "retirement layer %0d pass %0d saturated %0d, expected %0d %0d %0d",
               retire.layer,
               retire.pass,
               retire.saturated,
               head.layer,
               head.pass,
               head.saturated
               ));
          break;
        end
        if (head.data) slot_busy[head.oslot] = 1'b0;
        coverage["squashed_dropped"]++;
      end
      if (!matched && errors == 0) fail("retirement with nothing expected");
    end
  end

  always @(posedge clk) begin
    if (rst_n && obuf.req_valid && obuf.req_ready) begin
      read_queue.push_back('{obuf.req_addr[OBUF_AW-1:OBUF_LAW], int'(obuf.req_addr[OBUF_LAW-1:0]),
                           job_word == job_queue[0].words - 1});
      if (job_word == job_queue[0].words - 1) begin
        void'(job_queue.pop_front());
        job_word = 0;
      end else begin
        job_word++;
      end
    end
    if (rst_n && obuf.rsp_valid) begin
      if (read_queue.size() == 0) begin
        fail("read response without a request");
      end else begin
        read_t r;
        r = read_queue.pop_front();
        for (int b = 0; b < WORD_BYTES; b++) begin
          if (exp_mask[r.oslot][r.word][b] && obuf.rsp_data[8*b+:8] !== exp_byte[r.oslot][r.word][b])
          begin
            fail($sformatf(
                 "slot %0d word %0d byte %0d is %02x, expected %02x",
                 r.oslot,
                 r.word,
                 b,
                 obuf.rsp_data[8*b+:8],
                 exp_byte[r.oslot][r.word][b]
                 ));
          end
        end
        words_checked++;
        if (r.last) slot_busy[r.oslot] = 1'b0;
      end
    end
    if (rst_n && job_queue.size() != 0 && $urandom_range(0, 99) < read_rate) begin
      obuf.req_valid <= 1'b1;
      obuf.req_addr  <= {BANK_W'(job_queue[0].oslot), OBUF_LAW'(job_word)};
    end else begin
      obuf.req_valid <= 1'b0;
      obuf.req_addr  <= OBUF_AW'($urandom);
    end
  end

  task automatic wait_quiet();
    int waited = 0;
    while (retire_queue.size() != 0 || job_queue.size() != 0 || read_queue.size() != 0) begin
      @(posedge clk);
      waited++;
      if (waited > WATCHDOG) begin
        fail($sformatf(
             "stuck with %0d retirements, %0d jobs and %0d reads outstanding",
             retire_queue.size(),
             job_queue.size(),
             read_queue.size()
             ));
        $finish;
      end
    end
  endtask

  // a flush after the reads of retired slots, as at the end of a drain
  task automatic flush_all();
    repeat ($urandom_range(0, 12)) @(posedge clk);
    while (job_queue.size() != 0 || read_queue.size() != 0) @(posedge clk);
    @(posedge clk);
    ctl.flush <= 1'b1;
    @(posedge clk);
    ctl.flush  <= 1'b0;
    ctl.squash <= '0;
    @(posedge clk);
    while (job_queue.size() != 0 || read_queue.size() != 0) @(posedge clk);
    retire_queue.delete();
    squashed = '0;
    for (int s = 0; s < OSLOTS; s++) slot_busy[s] = 1'b0;
    coverage["flush"]++;
  endtask

  // squash a layer part way through one of its commands, with a few more of its beats still
  // arriving, then continue with later layers and flush
  task automatic squash_episode();
    cmd_t c;
    logic finished;
    int   later;
    run_commands($urandom_range(0, 3));
    layer = layer + 1'b1;
    c = make_cmd($urandom_range(0, 1) ? PASS_ELEM : PASS_OUT);
    c.rows = 1 + (c.rows > 1);
    c.words = c.rows * words_of(c.row_bytes, c.out16);
    take_slot(c);
    drive_cmd(c, $urandom_range(0, 3), 1'b1, finished);
    @(posedge clk);
    idle_beat();
    repeat ($urandom_range(0, 12)) @(posedge clk);
    ctl.squash[c.layer] <= 1'b1;
    squashed[c.layer] = 1'b1;
    coverage["squash"]++;
    if ($urandom_range(0, 1) == 1) begin
      drive_cmd(c, $urandom_range(1, 2), 1'b0, finished);
      coverage["beats_after_squash"]++;
    end
    later = $urandom_range(0, 2);
    run_commands(later);
    if ($urandom_range(0, 1) == 1) wait_quiet_unsquashed();
    flush_all();
  endtask

  task automatic wait_quiet_unsquashed();
    int waited = 0;
    forever begin
      logic pending = (job_queue.size() != 0) || (read_queue.size() != 0);
      foreach (retire_queue[i]) pending |= !squashed[retire_queue[i].layer];
      if (!pending) break;
      @(posedge clk);
      waited++;
      if (waited > WATCHDOG) begin
        fail("stuck before the flush");
        $finish;
      end
    end
  endtask

  // a flush with a command part way, beats in flight and nothing squashed
  task automatic flush_episode();
    cmd_t c;
    logic finished;
    run_commands($urandom_range(0, 3));
    layer = layer + 1'b1;
    c = make_cmd($urandom_range(0, 1) ? PASS_ELEM : PASS_OUT);
    take_slot(c);
    drive_cmd(c, $urandom_range(1, 5), 1'b1, finished);
    @(posedge clk);
    idle_beat();
    ctl.flush <= 1'b1;
    @(posedge clk);
    ctl.flush <= 1'b0;
    @(posedge clk);
    while (job_queue.size() != 0 || read_queue.size() != 0) @(posedge clk);
    retire_queue.delete();
    for (int s = 0; s < OSLOTS; s++) slot_busy[s] = 1'b0;
    coverage["flush_open"]++;
  endtask

  // every row length class and both formats, one command at a time
  task automatic directed();
    int lengths[] = '{
        1,
        15,
        16,
        17,
        31,
        32,
        33,
        47,
        48,
        49,
        63,
        64,
        65,
        100,
        1023,
        1024,
        2047,
        2048
    };
    foreach (lengths[i]) begin
      for (int out16 = 0; out16 < 2; out16++) begin
        for (int p = 0; p < 2; p++) begin
          cmd_t c;
          logic finished;
          if (out16 == 1 && lengths[i] > ROW_BYTES_MAX / 2) continue;
          layer = layer + 1'b1;
          c = make_cmd(p == 0 ? PASS_ELEM : PASS_OUT);
          c.out16 = 1'(out16);
          c.row_bytes = lengths[i];
          c.rows = OSLOT_WORDS / words_of(c.row_bytes, c.out16);
          if (c.rows > 3) c.rows = 3;
          c.words = c.rows * words_of(c.row_bytes, c.out16);
          take_slot(c);
          drive_cmd(c, -1, 1'b1, finished);
        end
      end
    end
    @(posedge clk);
    idle_beat();
    wait_quiet();
  endtask

  initial begin
    int seed = 1;
    int commands = 400;
    string test = "all";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("commands=%d", commands));
    void'($value$plusargs("test=%s", test));
    void'($urandom(seed));
    for (int s = 0; s < OSLOTS; s++) slot_busy[s] = 1'b0;
    beat.valid = 1'b0;
    beat.layer = '0;
    beat.pass = PASS_ELEM;
    beat.oslot = '0;
    beat.out16 = 1'b0;
    beat.q = '0;
    beat.zy = '0;
    beat.norm = '0;
    beat.recip = '0;
    idle_beat();
    ctl.squash = '0;
    ctl.flush = 1'b0;
    ctl.valid = 1'b0;
    ctl.cmd = '0;
    obuf.req_valid = 1'b0;
    obuf.req_addr = '0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    if (test == "all" || test == "directed") directed();

    if (test == "all" || test == "random") begin
      gap_rate  = 0;
      read_rate = 100;
      run_commands(commands / 4);
      gap_rate  = 30;
      read_rate = 20;
      run_commands(commands / 4);
      gap_rate  = 5;
      read_rate = 60;
      run_commands(commands / 2);
      wait_quiet();
    end

    if (test == "all" || test == "squash") begin
      gap_rate  = 10;
      read_rate = 70;
      for (int n = 0; n < 24; n++) begin
        if (n % 3 == 2) flush_episode();
        else squash_episode();
      end
      run_commands(40);
      wait_quiet();
    end

    repeat (20) @(posedge clk);
    foreach (coverage[name]) $display("coverage %s %0d", name, coverage[name]);
    $display("retired %0d commands, checked %0d words", retired, words_checked);
    if (test == "all") begin
      string needed[] = '{
          "out8",
          "out16",
          "row_ends_low",
          "row_ends_high",
          "odd_row",
          "full_slot",
          "saturated",
          "all_slots_busy",
          "squash",
          "flush",
          "flush_open",
          "beats_after_squash",
          "ratio_one"
      };
      foreach (needed[i]) begin
        if (!coverage.exists(needed[i])) fail($sformatf("scenario %s never ran", needed[i]));
      end
    end
    if (errors == 0) $display("PASS seed %0d", seed);
    else $display("FAIL seed %0d with %0d errors", seed, errors);
    $finish;
  end

  initial begin
    #(2 * 5000000);
    $display("FAIL time-out");
    $finish;
  end

endmodule
