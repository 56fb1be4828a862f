module tb_datapath;
  import gw_pkg::*;

  localparam int CODES_PER_WORD = WORD_W / CODE_W;
  localparam int BLOCK_CODES = LANES * TERMS;
  localparam int DW_BLOCK_CODES = LANES * TAPS;
  localparam int STREAMS = 40;
  localparam int DRAIN_CYCLES = 12;
  localparam int TIMEOUT_CYCLES = 2_000_000;
  localparam logic [TERM_W-1:0] TERM_MAX = 8'h3c;
  localparam int SUM_MAX = 2 * TERMS * 7 * 255 * 16;

  typedef enum int {
    END_NORMAL,
    END_BAD,
    END_ABORT
  } stream_end_e;

  typedef enum int {
    ACT_RANDOM,
    ACT_MAX_POS,
    ACT_MAX_NEG,
    ACT_ALL_PAD
  } act_mode_e;

  class weight_block;
    bit dw;
    bit bad;
    bit max_block;
    logic [LAYER_W-1:0] layer;
    int words;
    logic [CODE_W-1:0] codes[];
  endclass

  class beat_item;
    logic [LANES-1:0][TAPS-1:0][ACT_W-1:0] act;
    logic [LANES-1:0][TAPS-1:0] pad;
    beat_tag_t tag;
    logic signed [ACC_W-1:0] total[LANES];
  endclass

  logic clk;
  logic rst_n;

  gw_fill_if fill ();
  gw_beat_if beat ();
  gw_mult_if mult ();
  gw_wset_if wset ();
  gw_wgt_ctl_if wgt_ctl ();
  gw_lane_if lane ();

  gw_wgt u_wgt (
      .clk  (clk),
      .rst_n(rst_n),
      .fill (fill.sink),
      .mult (mult.monitor),
      .wset (wset.wgt),
      .ctl  (wgt_ctl.wgt)
  );

  gw_mult_bank u_mult_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .beat (beat.sink),
      .mult (mult.source)
  );

  gw_pe_array u_pe_array (
      .clk  (clk),
      .rst_n(rst_n),
      .mult (mult.sink),
      .wset (wset.pe),
      .lane (lane.source)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // deterministic random source
  int unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int below(int n);
    return int'(rnd() % n);
  endfunction

  function automatic bit chance(int percent);
    return below(100) < percent;
  endfunction

  function automatic int idle_cycles(int percent);
    int cycles;
    cycles = 0;
    while (chance(percent)) cycles++;
    return cycles;
  endfunction

  // scoreboard state
  int errors;
  int lane_checks;
  int beats_sent;
  int dw_beats;
  int max_sums;
  int zero_sums;
  int bad_blocks;
  int flushes;
  int copy_flushes;
  int held_copies;
  int fill_stalls;
  int first_beats;

  weight_block stream_blocks[$];
  beat_item expected[$];
  int ring_ptr;
  int free_words;
  int loaded_count;
  bit stop_fill;
  bit fill_busy;

  // weight code model
  function automatic logic [TERM_W-1:0] legal_term();
    int pick;
    logic [2:0] mag;
    logic [2:0] exp;
    pick = below(5);
    case (pick)
      0: mag = 3'd0;
      1: mag = 3'd1;
      2: mag = 3'd3;
      3: mag = 3'd5;
      default: mag = 3'd7;
    endcase
    exp = 3'(below(5));
    return {1'(below(2)), 1'b0, mag, exp};
  endfunction

  function automatic logic [CODE_W-1:0] legal_code();
    int pick;
    logic [TERM_W-1:0] first;
    logic [TERM_W-1:0] second;
    first = legal_term();
    pick  = below(10);
    case (pick)
      0, 1: return '0;
      2: return {TERM_MAX ^ {first[7], 7'd0}, TERM_MAX ^ {first[7], 7'd0}};
      3: return {first ^ 8'h80, first};
      4: return {8'h00, first};
      5: return {first, 8'h80};
      default: begin
        second = legal_term();
        return {second, first};
      end
    endcase
  endfunction

  function automatic logic [TERM_W-1:0] illegal_term();
    int pick;
    logic [TERM_W-1:0] term;
    term = legal_term();
    pick = below(3);
    case (pick)
      0: term[6] = 1'b1;
      1: term[5:3] = 3'(2 * (1 + below(3)));
      default: term[2:0] = 3'(5 + below(3));
    endcase
    return term;
  endfunction

  function automatic int term_value(logic [TERM_W-1:0] term);
    int value;
    value = int'(term[5:3]) << term[2:0];
    return term[7] ? -value : value;
  endfunction

  function automatic int weight_value(logic [CODE_W-1:0] code);
    return term_value(code[7:0]) + term_value(code[15:8]);
  endfunction

  function automatic weight_block make_block(bit dw, bit bad, bit max_block,
                                             logic [LAYER_W-1:0] layer);
    weight_block block;
    int count;
    block = new();
    block.dw = dw;
    block.bad = bad;
    block.max_block = max_block;
    block.layer = layer;
    count = dw ? DW_BLOCK_CODES : BLOCK_CODES;
    block.words = count / CODES_PER_WORD;
    block.codes = new[count];
    for (int i = 0; i < count; i++) begin
      if (max_block) begin
        block.codes[i] = {TERM_MAX, TERM_MAX} ^ {layer[0], 7'd0, layer[0], 7'd0};
      end else begin
        block.codes[i] = legal_code();
      end
    end
    if (bad) begin
      for (int k = 0; k <= below(3); k++) begin
        int i;
        i = below(count);
        if (chance(50)) begin
          block.codes[i][7:0] = illegal_term();
        end else begin
          block.codes[i][15:8] = illegal_term();
        end
      end
    end
    return block;
  endfunction

  // expected lane sums, computed from the weights as integers
  function automatic void model_beat(beat_item item, weight_block block);
    for (int l = 0; l < LANES; l++) begin
      longint total;
      total = 0;
      for (int j = 0; j < TERMS; j++) begin
        int slot;
        int tap;
        int group;
        int diff;
        logic [CODE_W-1:0] code;
        slot = j / TAPS;
        tap  = j % TAPS;
        if (block.dw) begin
          if (slot != 0) continue;
          group = l;
          code  = block.codes[l*TAPS+tap];
        end else begin
          group = slot;
          code  = block.codes[l*TERMS+j];
        end
        if (item.pad[group][tap]) begin
          diff = 0;
        end else begin
          diff = int'($signed(item.act[group][tap])) - int'($signed(item.tag.zx));
        end
        total += longint'(diff) * longint'(weight_value(code));
      end
      item.total[l] = ACC_W'(total);
    end
  endfunction

  // drivers change inputs at the falling edge and monitors sample there too
  task automatic fill_block(weight_block block);
    while (free_words < block.words) begin
      if (stop_fill) return;
      @(negedge clk);
    end
    free_words -= block.words;
    for (int w = 0; w < block.words; w++) begin
      logic [WORD_W-1:0] data;
      if (stop_fill) return;
      repeat (idle_cycles(30)) @(negedge clk);
      for (int c = 0; c < CODES_PER_WORD; c++) begin
        data[c*CODE_W+:CODE_W] = block.codes[w*CODES_PER_WORD+c];
      end
      fill_busy = 1'b1;
      fill.valid = 1'b1;
      fill.addr = STORE_AW'(ring_ptr);
      fill.data = data;
      fill.req_end = (w == block.words - 1);
      fill.line_end = (w == block.words - 1);
      fill.layer = block.layer;
      fill.err = 1'b0;
      forever begin
        bit accepted;
        #1 accepted = fill.ready;
        @(negedge clk);
        if (accepted) break;
      end
      fill.valid = 1'b0;
      fill_busy  = 1'b0;
      ring_ptr   = (ring_ptr + 1) % WGT_WORDS;
    end
  endtask

  task automatic fill_stream();
    foreach (stream_blocks[b]) begin
      fill_block(stream_blocks[b]);
      if (stop_fill) return;
    end
  endtask

  // beat driver, issuing as gw_seq does
  task automatic send_beat(weight_block block, int index, bit first, act_mode_e mode);
    beat_item item;
    item = new();
    item.tag = beat_tag_t'({rnd(), rnd(), rnd()});
    item.tag.layer = block.layer;
    item.tag.dw = block.dw;
    item.tag.wset = 1'(index);
    item.tag.chunk_first = first;
    for (int i = 0; i < LANES; i++) begin
      for (int t = 0; t < TAPS; t++) begin
        item.act[i][t] = ACT_W'(rnd());
        item.pad[i][t] = chance(10);
      end
    end
    case (mode)
      ACT_MAX_POS: begin
        item.tag.zx = 8'h80;
        item.act = {(LANES * TAPS) {8'h7f}};
        item.pad = '0;
      end
      ACT_MAX_NEG: begin
        item.tag.zx = 8'h7f;
        item.act = {(LANES * TAPS) {8'h80}};
        item.pad = '0;
      end
      ACT_ALL_PAD: item.pad = '1;
      default: ;
    endcase
    model_beat(item, block);
    expected.push_back(item);
    beat.valid = 1'b1;
    beat.act   = item.act;
    beat.pad   = item.pad;
    beat.tag   = item.tag;
    @(negedge clk);
    beat.valid = 1'b0;
    beats_sent++;
    if (first) first_beats++;
    if (block.dw) dw_beats++;
  endtask

  // the stationary set must hold the block once it is loaded
  task automatic check_set(weight_block block, int index);
    for (int l = 0; l < LANES; l++) begin
      for (int j = 0; j < TERMS; j++) begin
        logic [CODE_W-1:0] code;
        if (block.dw) begin
          code = (j < TAPS) ? block.codes[l*TAPS+j] : '0;
        end else begin
          code = block.codes[l*TERMS+j];
        end
        if (wset.code[index%2][l][j] !== code) begin
          $error("block %0d set %0d lane %0d term %0d code %h, expected %h", index, index % 2, l,
                 j, wset.code[index%2][l][j], code);
          errors++;
        end
      end
    end
  endtask

  task automatic compute_stream(stream_end_e ending, int abort_block);
    foreach (stream_blocks[b]) begin
      weight_block block;
      int beats;
      block = stream_blocks[b];
      while (loaded_count <= b) begin
        @(negedge clk);
      end
      if (block.bad) return;
      check_set(block, b);
      beats = 1 + below(chance(20) ? 40 : 8);
      if (ending == END_ABORT && b == abort_block) beats = 1 + below(2);
      for (int k = 0; k < beats; k++) begin
        act_mode_e mode;
        repeat (idle_cycles(25)) @(negedge clk);
        if (block.max_block || chance(5)) begin
          mode = block.layer[1] ? ACT_MAX_NEG : ACT_MAX_POS;
        end else if (chance(3)) begin
          mode = ACT_ALL_PAD;
        end else begin
          mode = ACT_RANDOM;
        end
        send_beat(block, b, k == 0, mode);
      end
      if (ending == END_ABORT && b == abort_block) return;
    end
  endtask

  // block loaded monitor
  always @(negedge clk) begin
    if (rst_n && wgt_ctl.block_loaded) begin
      if (loaded_count >= stream_blocks.size()) begin
        $error("block_loaded with no block filled");
        errors++;
      end else begin
        weight_block block;
        block = stream_blocks[loaded_count];
        if (wgt_ctl.block_bad !== block.bad || wgt_ctl.block_layer !== block.layer) begin
          $error("block %0d loaded bad %0b layer %0d, expected bad %0b layer %0d", loaded_count,
                 wgt_ctl.block_bad, wgt_ctl.block_layer, block.bad, block.layer);
          errors++;
        end
        if (loaded_count >= 2 && first_beats < loaded_count) begin
          $error("block %0d loaded before the first beat of block %0d", loaded_count,
                 loaded_count - 1);
          errors++;
        end
        if (block.bad) bad_blocks++;
        free_words += block.words;
        loaded_count++;
      end
    end
  end

  // stimulus coverage
  always @(negedge clk) begin
    if (rst_n && u_wgt.block_out_valid && !u_wgt.copy_active && !u_wgt.copy_start) held_copies++;
    if (rst_n && fill.valid && !fill.ready) fill_stalls++;
  end

  // lane sum scoreboard
  always @(negedge clk) begin
    if (rst_n && lane.valid) begin
      if (expected.size() == 0) begin
        $error("lane sums with no beat outstanding");
        errors++;
      end else begin
        beat_item item;
        logic [LANES-1:0][ACC_W-1:0] sums;
        item = expected.pop_front();
        sums = lane.sum;
        if (lane.tag !== item.tag) begin
          $error("lane tag mismatch");
          errors++;
        end
        for (int l = 0; l < LANES; l++) begin
          lane_checks++;
          if ($signed(sums[l]) !== item.total[l]) begin
            $error("beat %0d lane %0d sum %0d, expected %0d", beats_sent - expected.size(), l,
                   $signed(sums[l]), item.total[l]);
            errors++;
          end
          if (item.total[l] == 0) zero_sums++;
          if (item.total[l] == SUM_MAX || item.total[l] == -SUM_MAX) begin
            max_sums++;
          end
        end
      end
    end
  end

  task automatic drain();
    while (expected.size() != 0 || fill_busy) begin
      @(negedge clk);
    end
    repeat (DRAIN_CYCLES) @(negedge clk);
  endtask

  task automatic flush_engine();
    if (u_wgt.copy_active || u_wgt.read_valid || u_wgt.load_valid) copy_flushes++;
    wgt_ctl.flush = 1'b1;
    @(negedge clk);
    wgt_ctl.flush = 1'b0;
    @(negedge clk);
    flushes++;
  endtask

  task automatic run_stream(int number);
    int pick;
    stream_end_e ending;
    int count;
    int bad_block;
    int abort_block;
    bit dw;
    logic [LAYER_W-1:0] layer;

    pick = below(6);
    case (pick)
      0: ending = END_BAD;
      1: ending = END_ABORT;
      default: ending = END_NORMAL;
    endcase
    count = 1 + below(chance(30) ? 60 : 12);
    bad_block = below(count);
    abort_block = below(count);
    layer = LAYER_W'(rnd());
    dw = chance(40);

    stream_blocks.delete();
    for (int b = 0; b < count; b++) begin
      if (chance(15)) begin
        layer = layer + 1'b1;
        dw = chance(40);
      end
      stream_blocks.push_back(make_block(dw, ending == END_BAD && b == bad_block, chance(8), layer
                              ));
    end

    ring_ptr = below(WGT_WORDS);
    free_words = WGT_WORDS;
    loaded_count = 0;
    first_beats = 0;
    stop_fill = 1'b0;

    fork
      fill_stream();
      begin
        compute_stream(ending, abort_block);
        if (ending != END_NORMAL) stop_fill = 1'b1;
      end
    join

    if (ending == END_NORMAL && loaded_count != count) begin
      $error("stream %0d loaded %0d of %0d blocks", number, loaded_count, count);
      errors++;
    end
    if (ending == END_BAD) begin
      repeat (DRAIN_CYCLES) @(negedge clk);
      if (loaded_count != bad_block + 1) begin
        $error("stream %0d loaded %0d blocks past a bad block %0d", number, loaded_count,
               bad_block);
        errors++;
      end
    end

    if (ending == END_ABORT) begin
      // flush while a copy may still run
      while (fill_busy) @(negedge clk);
      repeat (below(DRAIN_CYCLES)) @(negedge clk);
      flush_engine();
      drain();
    end else begin
      drain();
      flush_engine();
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 32'h9e37_79b9 ^ seed;
    void'(rnd());

    rst_n = 1'b0;
    fill.valid = 1'b0;
    fill.addr = '0;
    fill.data = '0;
    fill.req_end = 1'b0;
    fill.line_end = 1'b0;
    fill.layer = '0;
    fill.err = 1'b0;
    beat.valid = 1'b0;
    beat.act = '0;
    beat.pad = '0;
    beat.tag = '0;
    wgt_ctl.flush = 1'b0;
    fill_busy = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    for (int s = 0; s < STREAMS; s++) begin
      run_stream(s);
    end

    if (expected.size() != 0) begin
      $error("%0d beats without lane sums", expected.size());
      errors++;
    end
    $display(
        "datapath seed %0d: %0d beats (%0d depthwise), %0d lane sums, %0d zero, %0d at the bound",
        seed, beats_sent, dw_beats, lane_checks, zero_sums, max_sums);
    $display("datapath seed %0d: %0d bad blocks, %0d flushes, %0d during a copy", seed, bad_blocks,
             flushes, copy_flushes);
    $display("datapath seed %0d: %0d cycles with a copy held, %0d fill stalls", seed, held_copies,
             fill_stalls);
    if (errors != 0 || max_sums == 0 || bad_blocks == 0 || dw_beats == 0 || held_copies == 0 ||
        fill_stalls == 0) begin
      $fatal(1, "datapath FAIL with %0d errors", errors);
    end
    $display("datapath PASS");
    $finish;
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(negedge clk);
    $fatal(1, "datapath FAIL: watchdog");
  end

endmodule
