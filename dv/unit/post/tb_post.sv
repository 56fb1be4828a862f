module tb_post;
  import gw_pkg::*;

  localparam int BANK_W = OBUF_AW - OBUF_LAW;
  localparam int REGION_MAX = OBUF_BANK_WORDS / 2;
  localparam int BATCHES = 120;
  localparam longint A_LIMIT = 64'sd1 << 30;

  typedef enum int {
    REC_RANDOM,
    REC_TIE,
    REC_SHIFT0,
    REC_SHIFT31,
    REC_FOUR,
    REC_KINDS
  } rec_kind_e;

  typedef struct {
    int   width;
    logic pool;
    int   words;
  } row_t;

  typedef struct {
    logic [LANES-1:0]   bad;
    logic [LAYER_W-1:0] layer;
  } load_t;

  typedef struct {
    logic [OUT_CH_W-1:0] count;
    logic [LAYER_W-1:0]  layer;
  } sat_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;

  gw_acc_if acc ();
  gw_fill_if fill ();
  gw_obuf_rd_if obuf ();
  gw_post_ctl_if ctl ();

  gw_post u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .acc  (acc.sink),
      .fill (fill.sink),
      .obuf (obuf.post),
      .ctl  (ctl.post)
  );

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // state of the model
  param_t slot_rec[PSLOTS][LANES];
  int expected[OBUF_BANKS][OBUF_BANK_WORDS][WORD_BYTES];
  int even_row[LANES][MAP_MAX];
  load_t load_queue[$];
  sat_t sat_queue[$];
  int released_expected = 0;
  int released_seen = 0;
  int done_expected = 0;
  int done_seen = 0;
  int outputs = 0;
  int saturated = 0;
  int ties = 0;
  int words_checked = 0;
  int coverage[string];

  task automatic fail(string message);
    $display("ERROR at cycle %0d: %s", cycle, message);
    errors++;
  endtask

  // reference requant in wide integers
  function automatic longint scale_of(param_t rec);
    longint scale = 0;
    for (int t = 0; t < SCALE_TERMS; t++) begin
      if (rec.scale[t].enable) begin
        scale += rec.scale[t].sign ? -(64'sd1 << rec.scale[t].exp) : (64'sd1 << rec.scale[t].exp);
      end
    end
    return scale;
  endfunction

  function automatic void requant(param_t rec, logic [ACC_W-1:0] acc_value, output int y,
                                  output bit sat);
    longint a = longint'($signed(acc_value)) + longint'($signed(rec.bias));
    longint product = a * scale_of(rec);
    longint magnitude;
    longint rounded;
    longint v;
    longint lower = longint'($signed(rec.clamp_lo));
    longint upper = longint'($signed(rec.clamp_hi));
    if (rec.shift == 0) begin
      rounded = product;
    end else begin
      magnitude = (product < 0) ? -product : product;
      magnitude = (magnitude + (64'sd1 << (rec.shift - 1))) >> rec.shift;
      rounded   = (product < 0) ? -magnitude : magnitude;
      if (product[rec.shift-1] && (product & ((64'sd1 << (rec.shift - 1)) - 1)) == 0) begin
        if (product < 0) coverage["tie_negative"]++;
        else coverage["tie_positive"]++;
        if (product == (64'sd1 << (rec.shift - 1))) coverage["half_positive"]++;
        if (product == -(64'sd1 << (rec.shift - 1))) coverage["half_negative"]++;
      end
    end
    v   = rounded + longint'($signed(rec.zy));
    sat = (v < -128) || (v > 127);
    if (v < lower) v = lower;
    if (v > upper) v = upper;
    y = int'(v);
    if (rec.shift == 0) coverage["shift_0"]++;
    if (rec.shift == 31) coverage["shift_31"]++;
    if (rec.scale[0].enable && rec.scale[1].enable && rec.scale[2].enable && rec.scale[3].enable)
      coverage["four_terms"]++;
    if (sat) coverage["saturated"]++;
    if (!sat && y == upper && upper < 127) coverage["clamp_high"]++;
    if (!sat && y == lower && lower > -128) coverage["clamp_low"]++;
  endfunction

  // records
  function automatic param_t make_record(rec_kind_e kind);
    param_t rec = '0;
    int exponent;
    int low;
    int high;
    rec.bias = BIAS_W'($urandom);
    rec.zy = ACT_W'($urandom_range(0, 3) == 0 ? 0 : $urandom);
    low = $urandom_range(0, 255) - 128;
    high = $urandom_range(0, 255) - 128;
    if (low > high) begin
      int swap = low;
      low  = high;
      high = swap;
    end
    case ($urandom_range(
        0, 3
    ))
      0: begin
        low  = -128;
        high = 127;
      end
      1: begin
        low  = 0;
        high = ($urandom_range(0, 1) == 1) ? 6 : 127;
      end
      default: ;
    endcase
    rec.clamp_lo = ACT_W'(low);
    rec.clamp_hi = ACT_W'(high);
    case (kind)
      REC_TIE: begin
        exponent = $urandom_range(0, SCALE_EXP_MAX);
        rec.scale[$urandom_range(0, SCALE_TERMS-1)] = {1'b1, 1'($urandom), 1'b0, 5'(exponent)};
        rec.shift = 5'($urandom_range(exponent + 1, (exponent + 29 < 31) ? exponent + 29 : 31));
      end
      REC_FOUR: begin
        for (int t = 0; t < SCALE_TERMS; t++) begin
          rec.scale[t] = {1'b1, 1'($urandom), 1'b0, 5'($urandom_range(0, SCALE_EXP_MAX))};
        end
        rec.shift = 5'($urandom_range(0, 31));
      end
      default: begin
        for (int t = 0; t < SCALE_TERMS; t++) begin
          rec.scale[t] = {1'($urandom), 1'($urandom), 1'b0, 5'($urandom_range(0, SCALE_EXP_MAX))};
        end
        rec.shift = 5'($urandom_range(0, 31));
      end
    endcase
    if (kind == REC_SHIFT0) rec.shift = 0;
    if (kind == REC_SHIFT31) rec.shift = 31;
    return rec;
  endfunction

  function automatic param_t break_record(param_t rec);
    case ($urandom_range(
        0, 4
    ))
      0: rec.reserved[$urandom_range(0, 39)] = 1'b1;
      1: rec.shift_reserved[$urandom_range(0, 2)] = 1'b1;
      2: rec.scale[$urandom_range(0, 3)].reserved = 1'b1;
      3: rec.scale[$urandom_range(0, 3)].exp = 5'($urandom_range(SCALE_EXP_MAX + 1, 31));
      default: begin
        rec.clamp_lo = ACT_W'($urandom_range(1, 127));
        rec.clamp_hi = ACT_W'(-$signed(8'($urandom_range(0, 128))));
      end
    endcase
    return rec;
  endfunction

  // accumulator values that land near the output range, on exact ties or anywhere
  function automatic logic [ACC_W-1:0] make_acc(param_t rec);
    longint scale = scale_of(rec);
    longint magnitude = (scale < 0) ? -scale : scale;
    longint a;
    int exponent = 0;
    int span;
    int odd;
    int choice = $urandom_range(0, 9);
    while (magnitude > 1 && (magnitude & 1) == 0) begin
      magnitude >>= 1;
      exponent++;
    end
    if (choice < 3 && magnitude == 1 && rec.shift > exponent && rec.shift - exponent <= 29) begin
      span = (rec.shift - exponent - 1 >= 26) ? 0 : 4;
      odd = 2 * (int'($urandom_range(0, 2 * span + 1)) - span - 1) + 1;
      a = longint'(odd) <<< (rec.shift - exponent - 1);
      ties++;
    end else if (choice < 8 && scale != 0) begin
      a = ((longint'($urandom_range(0, 400)) - 200) <<< rec.shift) / scale;
      a += longint'($urandom_range(0, 2)) - 1;
    end else begin
      a = longint'($signed($urandom)) >>> $urandom_range(1, 24);
    end
    if (a >= A_LIMIT - (64'sd1 << BIAS_W)) a = A_LIMIT - (64'sd1 << BIAS_W);
    if (a <= -A_LIMIT + (64'sd1 << BIAS_W)) a = -A_LIMIT + (64'sd1 << BIAS_W);
    return ACC_W'(a - longint'($signed(rec.bias)));
  endfunction

  // fill port
  task automatic load_slot(int slot, logic [LAYER_W-1:0] layer, int broken);
    param_t recs [LANES];
    load_t  item;
    item.bad   = '0;
    item.layer = layer;
    for (int l = 0; l < LANES; l++) begin
      recs[l] = make_record(rec_kind_e'($urandom_range(0, REC_KINDS - 1)));
      if (broken > 0 && $urandom_range(0, 2) == 0) begin
        recs[l] = break_record(recs[l]);
        item.bad[l] = 1'b1;
      end
    end
    load_queue.push_back(item);
    // one nonblocking write per signal and time step, so gaps lower valid first
    for (int w = 0; w < PARAM_GROUP_WORDS; w++) begin
      if ($urandom_range(0, 3) == 0) begin
        fill.valid <= 1'b0;
        repeat ($urandom_range(1, 3)) @(posedge clk);
      end
      fill.valid <= 1'b1;
      fill.addr <= STORE_AW'(slot * PARAM_GROUP_WORDS + w);
      fill.data <= {recs[2*w+1], recs[2*w]};
      fill.req_end <= (w == PARAM_GROUP_WORDS - 1);
      fill.layer <= layer;
      fill.line_end <= 1'($urandom);
      fill.err <= 1'b0;
      @(posedge clk);
      while (!fill.ready) @(posedge clk);
    end
    fill.valid <= 1'b0;
    if (broken == 0) begin
      for (int l = 0; l < LANES; l++) slot_rec[slot][l] = recs[l];
    end
  endtask

  // beats
  task automatic drive_row(row_t row, int slot, int base, logic odd, int out_chans, int gap_percent,
                           logic last_row, logic [LAYER_W-1:0] layer);
    beat_tag_t tag;
    logic [LANES-1:0][ACC_W-1:0] values;
    int y[LANES];
    bit sat[LANES];
    int count;
    int pooled;
    int peak;
    for (int ox = 0; ox < row.width; ox++) begin
      if ($urandom_range(1, 100) <= gap_percent) begin
        repeat ($urandom_range(
            1, 3
        )) begin
          @(posedge clk);
          acc.valid <= 1'b0;
        end
      end
      tag = beat_tag_t'($bits(beat_tag_t)'({$urandom, $urandom}));
      tag.layer = layer;
      tag.pslot = PSLOT_W'(slot);
      tag.out_addr = OBUF_LAW'(base);
      tag.out_col = MAP_W'(ox);
      tag.out_chans = OUT_CH_W'(out_chans);
      tag.pool = row.pool;
      tag.pool_row_odd = odd;
      tag.row_end = (ox == row.width - 1);
      tag.slot_end = tag.row_end && last_row;
      tag.pslot_end = tag.row_end && (last_row || $urandom_range(0, 3) == 0);
      count = 0;
      for (int l = 0; l < LANES; l++) begin
        values[l] = make_acc(slot_rec[slot][l]);
        requant(slot_rec[slot][l], values[l], y[l], sat[l]);
        if (l < out_chans && sat[l]) count++;
      end
      saturated += count;
      outputs += out_chans;
      sat_queue.push_back('{OUT_CH_W'(count), layer});
      released_expected += tag.pslot_end;
      done_expected += tag.row_end && (!row.pool || odd);

      // expected buffer bytes
      for (int l = 0; l < out_chans; l++) begin
        if (!row.pool) begin
          expected[l][(base+ox/WORD_BYTES)%OBUF_BANK_WORDS][ox%WORD_BYTES] = y[l];
        end else if (!odd) begin
          even_row[l][ox] = y[l];
        end else if (ox % 2 == 0) begin
          even_row[l][ox] = (y[l] > even_row[l][ox]) ? y[l] : even_row[l][ox];
        end else begin
          pooled = ox / 2;
          peak   = even_row[l][ox-1];
          if (even_row[l][ox] > peak) peak = even_row[l][ox];
          if (y[l] > peak) peak = y[l];
          expected[l][(base+pooled/WORD_BYTES)%OBUF_BANK_WORDS][pooled%WORD_BYTES] = peak;
        end
      end

      @(posedge clk);
      acc.valid <= 1'b1;
      acc.acc   <= values;
      acc.tag   <= tag;
    end
  endtask

  // read port: requests, and responses checked against the model at request time
  typedef struct {
    int bank;
    int local_addr;
    int bytes[WORD_BYTES];
  } read_t;

  read_t read_queue[$];
  int read_list[$];
  bit reader_busy = 0;

  always @(posedge clk) begin
    read_t item;
    logic signed [ACT_W-1:0] got;
    if (rst_n && obuf.req_valid && obuf.req_ready) begin
      item.bank = int'(obuf.req_addr[OBUF_AW-1:OBUF_LAW]);
      item.local_addr = int'(obuf.req_addr[OBUF_LAW-1:0]);
      item.bytes = expected[item.bank][item.local_addr];
      read_queue.push_back(item);
    end
    if (rst_n && obuf.rsp_valid) begin
      if (read_queue.size() == 0) begin
        fail("response without request");
      end else begin
        item = read_queue.pop_front();
        for (int b = 0; b < WORD_BYTES; b++) begin
          got = obuf.rsp_data[b*8+:8];
          if (item.bytes[b] >= -128 && got !== 8'(item.bytes[b])) begin
            fail($sformatf(
                 "bank %0d word %0d byte %0d: got %0d, expected %0d",
                 item.bank,
                 item.local_addr,
                 b,
                 int'(got),
                 item.bytes[b]
                 ));
          end
        end
        words_checked++;
      end
    end
  end

  task automatic read_words(int percent);
    int address;
    reader_busy = 1;
    while (read_list.size() != 0) begin
      address = read_list.pop_front();
      if ($urandom_range(1, 100) > percent) begin
        obuf.req_valid <= 1'b0;
        repeat ($urandom_range(1, 3)) @(posedge clk);
      end
      obuf.req_valid <= 1'b1;
      obuf.req_addr  <= OBUF_AW'(address);
      @(posedge clk);
      while (!obuf.req_ready) @(posedge clk);
    end
    obuf.req_valid <= 1'b0;
    reader_busy = 0;
  endtask

  function automatic void queue_region(int base, int words, int lanes);
    for (int w = 0; w < words; w++) begin
      for (int l = 0; l < lanes; l++) begin
        read_list.push_back((l << OBUF_LAW) | ((base + w) % OBUF_BANK_WORDS));
      end
    end
  endfunction

  // control outputs
  bit reset_held = 0;

  always @(posedge clk) reset_held <= !rst_n;

  always @(posedge clk) begin
    load_t load;
    sat_t  sat;
    if (!rst_n && reset_held && (ctl.sat_valid || ctl.pslot_released || ctl.row_done
        || ctl.pslot_loaded || obuf.rsp_valid)) begin
      fail("output valid during reset");
    end
    if (rst_n) begin
      if (ctl.pslot_loaded) begin
        if (load_queue.size() == 0) begin
          fail("unexpected pslot_loaded");
        end else begin
          load = load_queue.pop_front();
          if (ctl.pslot_bad !== load.bad || ctl.pslot_layer !== load.layer) begin
            fail($sformatf(
                 "pslot_bad %h layer %0d, expected %h layer %0d",
                 ctl.pslot_bad,
                 ctl.pslot_layer,
                 load.bad,
                 load.layer
                 ));
          end
        end
      end
      if (ctl.sat_valid) begin
        if (sat_queue.size() == 0) begin
          fail("unexpected sat_valid");
        end else begin
          sat = sat_queue.pop_front();
          if (ctl.sat_count !== sat.count || ctl.sat_layer !== sat.layer) begin
            fail($sformatf(
                 "sat_count %0d layer %0d, expected %0d layer %0d",
                 ctl.sat_count,
                 ctl.sat_layer,
                 sat.count,
                 sat.layer
                 ));
          end
        end
      end
      released_seen += int'(ctl.pslot_released);
      done_seen += int'(ctl.row_done);
    end
  end

  // a batch is one output slot of a few rows in one region of the buffer
  function automatic int row_words(row_t row);
    int written = row.pool ? row.width / 2 : row.width;
    return (written + WORD_BYTES - 1) / WORD_BYTES;
  endfunction

  function automatic row_t pick_row(logic pool);
    int   widths[] = '{1, 31, 32, 33, 512, 64, 63, 65, 66, 62, 2, 7};
    row_t row;
    row.pool  = pool;
    row.width = widths[$urandom_range(0, widths.size()-1)];
    if ($urandom_range(0, 3) == 0) row.width = $urandom_range(1, MAP_MAX);
    if (pool) row.width = (row.width < 2) ? 2 : row.width & ~1;
    row.words = row_words(row);
    return row;
  endfunction

  int region_base = 0;
  int previous_base = 0;
  int previous_words = 0;
  int previous_lanes = 0;

  task automatic run_batch(int batch);
    row_t rows[$];
    row_t row;
    int words = 0;
    int base;
    int slot = (2 * batch) % PSLOTS;
    int out_chans = ($urandom_range(0, 2) == 0) ? $urandom_range(1, LANES) : LANES;
    logic pool = ($urandom_range(0, 2) == 0);
    int gap_percent = $urandom_range(0, 2) * 25;
    logic [LAYER_W-1:0] layer = LAYER_W'(batch);
    int next_slot = (slot + 2) % PSLOTS;

    // rows that fit half the buffer
    forever begin
      row = pick_row(pool);
      if (words + row.words > REGION_MAX || rows.size() == (pool ? 4 : 6)) break;
      rows.push_back(row);
      words += row.words;
      if (pool) begin
        rows.push_back(row);
      end
    end
    if (rows.size() == 0) begin
      row = pick_row(pool);
      row.width = pool ? 2 : 1;
      row.words = 1;
      rows.push_back(row);
      if (pool) rows.push_back(row);
      words = 1;
    end
    if (pool) coverage["pool_batches"]++;
    if (out_chans < LANES) coverage["partial_out_chans"]++;
    base = region_base;
    region_base = (region_base + words) % OBUF_BANK_WORDS;
    for (int w = 0; w < words; w++) begin
      for (int l = 0; l < LANES; l++) begin
        for (int b = 0; b < WORD_BYTES; b++) expected[l][(base+w)%OBUF_BANK_WORDS][b] = -1000;
      end
    end

    // previous region read back while this batch runs
    queue_region(previous_base, previous_words, previous_lanes);
    fork
      begin
        int row_base = base;
        for (int r = 0; r < rows.size(); r++) begin
          coverage[$sformatf("width_%0d", rows[r].width)]++;
          drive_row(rows[r], slot + (r % 2 == 1 && !pool ? 1 : 0), row_base, pool && (r % 2 == 1),
                    out_chans, gap_percent, r == rows.size() - 1, layer);
          if (!pool || r % 2 == 1) row_base = (row_base + rows[r].words) % OBUF_BANK_WORDS;
        end
        @(posedge clk);
        acc.valid <= 1'b0;
      end
      begin
        if ($urandom_range(0, 3) == 0) load_slot(next_slot, layer, 1);
        load_slot(next_slot, layer, 0);
        load_slot(next_slot + 1, layer, 0);
      end
      read_words($urandom_range(30, 100));
    join

    // wait for the slot, then read it back
    for (int wait_cycles = 0; done_seen != done_expected; wait_cycles++) begin
      if (wait_cycles > 100) begin
        fail("row_done missing");
        break;
      end
      @(posedge clk);
    end
    queue_region(base, words, out_chans);
    read_words(100);
    repeat (4) @(posedge clk);
    previous_base  = base;
    previous_words = words;
    previous_lanes = out_chans;
  endtask

  // beats of the next slot cut by a flush or a reset, with the last one still at the end of the
  // requant pipeline, and the slots loaded again from the first cycle after the cut
  task automatic cut_traffic(int batch, logic by_reset);
    beat_tag_t tag;
    logic [LANES-1:0][ACC_W-1:0] values;
    int y;
    bit sat;
    int count;
    int slot = (2 * batch) % PSLOTS;
    int beats = $urandom_range(7, 12);
    int gap = $urandom_range(0, 3);
    int out_chans = $urandom_range(1, LANES);
    logic [LAYER_W-1:0] layer = LAYER_W'(batch);
    int kept;

    queue_region(previous_base, previous_words, previous_lanes);
    read_words(100);
    while (read_queue.size() != 0) @(posedge clk);
    previous_words = 0;

    // a beat reaches sat_valid seven edges after it is taken, and the monitor skips the edge
    // that samples the reset
    kept = beats + gap - (by_reset ? 7 : 6);
    for (int ox = 0; ox < beats; ox++) begin
      tag = beat_tag_t'($bits(beat_tag_t)'({$urandom, $urandom}));
      tag.layer = layer;
      tag.pslot = PSLOT_W'(slot);
      tag.out_addr = OBUF_LAW'(region_base);
      tag.out_col = MAP_W'(ox);
      tag.out_chans = OUT_CH_W'(out_chans);
      tag.pool = 1'b0;
      tag.row_end = (ox == beats - 1);
      tag.slot_end = tag.row_end;
      tag.pslot_end = tag.row_end;
      count = 0;
      for (int l = 0; l < LANES; l++) begin
        values[l] = make_acc(slot_rec[slot][l]);
        requant(slot_rec[slot][l], values[l], y, sat);
        if (l < out_chans && sat) count++;
      end
      if (ox < kept) sat_queue.push_back('{OUT_CH_W'(count), layer});
      @(posedge clk);
      acc.valid <= 1'b1;
      acc.acc   <= values;
      acc.tag   <= tag;
    end
    @(posedge clk);
    acc.valid <= 1'b0;
    repeat (gap) @(posedge clk);

    if (by_reset) begin
      rst_n <= 1'b0;
      repeat ($urandom_range(1, 3)) @(posedge clk);
      rst_n <= 1'b1;
      coverage["reset_cut"]++;
    end else begin
      ctl.flush <= 1'b1;
      repeat ($urandom_range(1, 2)) @(posedge clk);
      ctl.flush <= 1'b0;
      coverage["flush_cut"]++;
    end
    load_slot(slot, layer, 0);
    load_slot(slot + 1, layer, 0);
  endtask

  initial begin
    string required[] = '{
        "tie_positive",
        "tie_negative",
        "half_positive",
        "half_negative",
        "shift_0",
        "shift_31",
        "four_terms",
        "clamp_high",
        "clamp_low",
        "saturated",
        "pool_batches",
        "partial_out_chans",
        "width_1",
        "width_31",
        "width_32",
        "width_33",
        "width_512",
        "width_62",
        "width_66",
        "reset_cut",
        "flush_cut"
    };
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    acc.valid = 1'b0;
    acc.acc = '0;
    acc.tag = '0;
    fill.valid = 1'b0;
    fill.addr = '0;
    fill.data = '0;
    fill.line_end = 1'b0;
    fill.req_end = 1'b0;
    fill.layer = '0;
    fill.err = 1'b0;
    obuf.req_valid = 1'b0;
    obuf.req_addr = '0;
    ctl.flush = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // a group cut short by a flush leaves no trace
    fill.valid <= 1'b1;
    fill.addr <= '0;
    fill.data <= '1;
    fill.req_end <= 1'b0;
    @(posedge clk);
    fill.valid <= 1'b0;
    ctl.flush  <= 1'b1;
    @(posedge clk);
    ctl.flush <= 1'b0;

    load_slot(0, '0, 0);
    load_slot(1, '0, 0);
    for (int batch = 0; batch < BATCHES; batch++) begin
      if (batch % 10 == 5) cut_traffic(batch, batch % 20 == 5);
      run_batch(batch);
    end

    repeat (20) @(posedge clk);
    if (load_queue.size() != 0) fail("pslot_loaded missing");
    if (sat_queue.size() != 0) fail("sat_valid missing");
    if (read_queue.size() != 0) fail("read responses missing");
    if (released_seen != released_expected) begin
      fail($sformatf("pslot_released %0d, expected %0d", released_seen, released_expected));
    end
    foreach (coverage[name]) $display("cover %s %0d", name, coverage[name]);
    foreach (required[i]) begin
      if (!coverage.exists(required[i])) fail($sformatf("not covered: %s", required[i]));
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS: %0d outputs, %0d saturated, %0d words read back", outputs, saturated,
             words_checked);
    $finish;
  end

endmodule
