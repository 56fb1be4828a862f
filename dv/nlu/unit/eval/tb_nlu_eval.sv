module tb_nlu_eval;
  import gw_pkg::*;
  import gw_nlu_pkg::*;

  localparam int MANT_COUNT = 1 << (MANT_W - 1);
  localparam int FILL_MAX = 256;
  localparam int GROUPS = 60;
  localparam int FLUSH_REQ = 9;
  localparam int FLUSH_AFTER = 100;
  localparam int TIMEOUT = 50_000_000;
  localparam int EVAL_IDLE_LIMIT = 20_000;
  localparam int POINTWISE_FILL_CYCLES = 296;
  localparam int SOFTMAX_FILL_CYCLES = 275;

  logic clk = 1'b0;
  logic rst_n;
  string dir;
  int errors = 0;
  int error_limit = 0;
  int parts_done = 0;

  always #1 clk = !clk;

  function automatic string path(string name);
    return {dir, "/", name};
  endfunction

  function automatic int open_vectors(string name);
    int fd;
    fd = $fopen(path(name), "r");
    if (fd == 0) begin
      $display("FAIL: cannot open %s", path(name));
      $finish;
    end
    return fd;
  endfunction

  task automatic error(string msg);
    errors++;
    if (errors <= 20) begin
      $display("ERROR at %0t: %s", $time, msg);
    end
    if (errors == error_limit) begin
      $display("FAIL: %0d errors, run ended at the error limit", errors);
      $finish;
    end
  endtask

  // chunk tables, every entry
  logic [U_INT_W-1:0] tab_index0;
  logic [CHUNK1_W-1:0] tab_index1;
  logic [CHUNK2_W-1:0] tab_index2;
  logic [CHUNK3_W-1:0] tab_index3;
  logic [CHUNK4_W-1:0] tab_index4;
  logic [4:0][CHAIN_W-1:0] tab_factor;

  gw_nlu_exp_tables u_tables (
      .index0 (tab_index0),
      .index1 (tab_index1),
      .index2 (tab_index2),
      .index3 (tab_index3),
      .index4 (tab_index4),
      .factor0(tab_factor[0]),
      .factor1(tab_factor[1]),
      .factor2(tab_factor[2]),
      .factor3(tab_factor[3]),
      .factor4(tab_factor[4])
  );

  task automatic run_tables();
    int fd;
    int count = 0;
    logic [63:0] table_no;
    logic [63:0] index;
    logic [63:0] value;
    fd = open_vectors("tables.txt");
    while ($fscanf(
        fd, "%h %h %h", table_no, index, value
    ) == 3) begin
      @(negedge clk);
      tab_index0 = U_INT_W'(index);
      tab_index1 = CHUNK1_W'(index);
      tab_index2 = CHUNK2_W'(index);
      tab_index3 = CHUNK3_W'(index);
      tab_index4 = CHUNK4_W'(index);
      @(posedge clk);
      if (tab_factor[table_no] !== CHAIN_W'(value)) begin
        error($sformatf("T%0d[%0d] = %h, expected %h", table_no, index, tab_factor[table_no], value
              ));
      end
      count++;
    end
    $fclose(fd);
    $display("tables: %0d entries of T0 to T4 compared", count);
    if (count != 928) error("table vector count is not 928");
  endtask

  // exponential
  logic exp_in_valid;
  logic [31:0] exp_in_tag;
  logic exp_u_over;
  logic [U_W-1:0] exp_u;
  logic exp_out_valid;
  logic [31:0] exp_out_tag;
  logic [EXP_W-1:0] exp_value;
  logic [EXP_W-1:0] exp_expected[$];
  int exp_sent = 0;
  int exp_checked = 0;

  gw_nlu_exp #(
      .TAG_W(32)
  ) u_exp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (exp_in_valid),
      .in_tag   (exp_in_tag),
      .u_over   (exp_u_over),
      .u        (exp_u),
      .out_valid(exp_out_valid),
      .out_tag  (exp_out_tag),
      .value    (exp_value)
  );

  task automatic run_exp();
    int fd;
    logic [63:0] u;
    logic [63:0] value;
    fd = open_vectors("exp.txt");
    while ($fscanf(
        fd, "%h %h", u, value
    ) == 2) begin
      @(negedge clk);
      exp_in_valid = 1'b1;
      exp_in_tag = exp_sent;
      exp_u_over = |u[63:U_W];
      exp_u = u[U_W-1:0];
      exp_expected.push_back(EXP_W'(value));
      exp_sent++;
    end
    $fclose(fd);
    @(negedge clk);
    exp_in_valid = 1'b0;
  endtask

  always @(negedge clk) begin
    if (rst_n && exp_out_valid) begin
      if (exp_expected.size() == 0) begin
        error("exp result without an argument");
      end else begin
        if (exp_value !== exp_expected[0] || exp_out_tag != exp_checked) begin
          error($sformatf(
                "exp argument %0d: %h, expected %h", exp_checked, exp_value, exp_expected[0]));
        end
        void'(exp_expected.pop_front());
        exp_checked++;
      end
    end
  end

  // reciprocal, every mantissa and then sampled sums
  logic [RECIP_W-1:0] mant_expected[MANT_COUNT];
  logic div_in_valid;
  logic [32:0] div_in_tag;
  logic [SUM_W-1:0] div_sum;
  logic div_out_valid;
  logic [32:0] div_out_tag;
  logic [NORM_W-1:0] div_norm;
  logic [RECIP_W-1:0] div_recip;
  logic [NORM_W+RECIP_W-1:0] div_expected[$];
  int div_sent = 0;
  int mant_checked = 0;
  int sum_checked = 0;

  gw_nlu_recip #(
      .TAG_W(33)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (div_in_valid),
      .in_tag   (div_in_tag),
      .sum      (div_sum),
      .out_valid(div_out_valid),
      .out_tag  (div_out_tag),
      .norm     (div_norm),
      .recip    (div_recip)
  );

  task automatic run_recip();
    int fd;
    logic [63:0] sum;
    logic [63:0] norm;
    logic [63:0] value;
    $readmemh(path("recip_mn.hex"), mant_expected);
    for (int m = 0; m < MANT_COUNT; m++) begin
      @(negedge clk);
      div_in_valid = 1'b1;
      div_in_tag = {1'b1, 32'(m)};
      div_sum = SUM_W'(MANT_COUNT + m) << NORM_MIN;
    end
    fd = open_vectors("recip.txt");
    while ($fscanf(
        fd, "%h %h %h", sum, norm, value
    ) == 3) begin
      @(negedge clk);
      div_in_valid = 1'b1;
      div_in_tag = {1'b0, 32'(div_sent)};
      div_sum = SUM_W'(sum);
      div_expected.push_back({NORM_W'(norm), RECIP_W'(value)});
      div_sent++;
    end
    $fclose(fd);
    @(negedge clk);
    div_in_valid = 1'b0;
  endtask

  always @(negedge clk) begin
    if (rst_n && div_out_valid) begin
      if (div_out_tag[32]) begin
        if (div_out_tag[31:0] != mant_checked || div_norm != NORM_W'(NORM_MIN)
            || div_recip !== mant_expected[div_out_tag[31:0]]) begin
          error($sformatf(
                "Mn %h: e %0d R %h, expected e 13 R %h",
                MANT_COUNT + mant_checked,
                div_norm,
                div_recip,
                mant_expected[mant_checked]
                ));
        end
        mant_checked++;
      end else if (div_expected.size() == 0) begin
        error("reciprocal without a sum");
      end else begin
        if ({div_norm, div_recip} !== div_expected[0] || div_out_tag[31:0] != sum_checked) begin
          error(
              $sformatf(
              "sum %0d: e %0d R %h, expected %h", sum_checked, div_norm, div_recip, div_expected[0]
              ));
        end
        void'(div_expected.pop_front());
        sum_checked++;
      end
    end
  end

  // ratio
  logic ratio_in_valid;
  logic [EXP_W-1:0] ratio_num;
  logic ratio_neg;
  logic [NORM_W-1:0] ratio_norm;
  logic [RECIP_W-1:0] ratio_recip;
  logic [Q_W-1:0] ratio_q;
  logic [OUT_W-1:0] ratio_zy;
  logic ratio_out16;
  logic ratio_out_valid;
  logic [OUT_W-1:0] ratio_code;
  logic ratio_sat;
  logic [OUT_W:0] ratio_expected[$];
  int ratio_checked = 0;

  gw_nlu_ratio u_ratio (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ratio_in_valid),
      .num      (ratio_num),
      .num_neg  (ratio_neg),
      .norm     (ratio_norm),
      .recip    (ratio_recip),
      .q        (ratio_q),
      .zy       (ratio_zy),
      .out16    (ratio_out16),
      .out_valid(ratio_out_valid),
      .code     (ratio_code),
      .sat      (ratio_sat)
  );

  task automatic run_ratio();
    int fd;
    logic [63:0] f[9];
    fd = open_vectors("ratio.txt");
    while ($fscanf(
        fd, "%h %h %h %h %h %h %h %h %h", f[0], f[1], f[2], f[3], f[4], f[5], f[6], f[7], f[8]
    ) == 9) begin
      @(negedge clk);
      ratio_in_valid = 1'b1;
      ratio_num = EXP_W'(f[0]);
      ratio_neg = f[1][0];
      ratio_norm = NORM_W'(f[2]);
      ratio_recip = RECIP_W'(f[3]);
      ratio_q = Q_W'(f[4]);
      ratio_zy = OUT_W'(f[5]);
      ratio_out16 = f[6][0];
      ratio_expected.push_back({f[8][0], OUT_W'(f[7])});
    end
    $fclose(fd);
    @(negedge clk);
    ratio_in_valid = 1'b0;
  endtask

  always @(negedge clk) begin
    if (rst_n && ratio_out_valid) begin
      if (ratio_expected.size() == 0) begin
        error("ratio result without an argument");
      end else begin
        if ({ratio_sat, ratio_code} !== ratio_expected[0]) begin
          error($sformatf(
                "ratio case %0d: sat %b code %h, expected %h",
                ratio_checked,
                ratio_sat,
                ratio_code,
                ratio_expected[0]
                ));
        end
        void'(ratio_expected.pop_front());
        ratio_checked++;
      end
    end
  end

  // whole evaluator, with table fills, sums and one flush
  gw_nlu_eval_if eval_bus ();
  gw_nlu_twrite_if twrite ();
  gw_nlu_recip_if recip ();
  gw_nlu_cmd_if cmd_bus ();

  gw_nlu_eval u_eval (
      .clk   (clk),
      .rst_n (rst_n),
      .eval  (eval_bus.eval),
      .twrite(twrite.eval),
      .recip (recip.eval),
      .ctl   (cmd_bus.ctl)
  );

  assign cmd_bus.valid  = 1'b0;
  assign cmd_bus.cmd    = '0;
  assign cmd_bus.squash = '0;

  typedef struct {
    logic set;
    int slot;
    logic last;
    logic [SUM_W-1:0] sum;
    logic [NORM_W-1:0] norm;
    logic [RECIP_W-1:0] recip;
  } sum_item_t;

  nlu_table_req_t fill_reqs[$];
  logic [ENTRY_W-1:0] fill_entries[$];
  int pending[$];
  int accepted[$];
  logic [ENTRY_W-1:0] seen[FILL_MAX];
  bit written[FILL_MAX];
  int writes = 0;
  int fills_checked = 0;
  int fill_start = 0;
  longint fill_cycles[4];
  int fill_fastest[4] = '{default: 0};
  int fill_count[4];

  logic [SUM_W-1:0] sum_pool[$];
  logic [NORM_W+RECIP_W-1:0] sum_pool_expected[$];
  sum_item_t sum_items[$];
  sum_item_t res_expected[$];
  int sum_next = 0;
  int groups_left = GROUPS;
  logic group_set = 1'b0;
  int res_checked = 0;
  bit flushed = 1'b0;
  bit eval_running = 1'b0;
  bit eval_done = 1'b0;
  int cycle = 0;
  int eval_idle = 0;

  task automatic load_eval_vectors();
    int fd;
    logic [63:0] f[7];
    logic [63:0] entry;
    fd = open_vectors("fill_req.txt");
    while ($fscanf(
        fd, "%h %h %h %h %h %h %h", f[0], f[1], f[2], f[3], f[4], f[5], f[6]
    ) == 7) begin
      nlu_table_req_t req;
      req.func = nlu_func_e'(f[0][1:0]);
      req.out16 = f[1][0];
      req.q = Q_W'(f[2]);
      req.zx = ACT_W'(f[3]);
      req.zy = OUT_W'(f[4]);
      req.m = SCALE_M_W'(f[5]);
      req.k = SCALE_K_W'(f[6]);
      req.tset = TSET_W'(fill_reqs.size() % TABLE_SETS);
      pending.push_back(fill_reqs.size());
      fill_reqs.push_back(req);
    end
    $fclose(fd);
    fd = open_vectors("fill_entries.hex");
    while ($fscanf(fd, "%h", entry) == 1) fill_entries.push_back(ENTRY_W'(entry));
    $fclose(fd);
    if (fill_entries.size() != fill_reqs.size() * FILL_MAX) error("fill entry count");
    fd = open_vectors("recip.txt");
    for (int i = 0; i < 4000; i++) begin
      logic [63:0] sum;
      logic [63:0] norm;
      logic [63:0] value;
      if ($fscanf(fd, "%h %h %h", sum, norm, value) != 3) break;
      sum_pool.push_back(SUM_W'(sum));
      sum_pool_expected.push_back({NORM_W'(norm), RECIP_W'(value)});
    end
    $fclose(fd);
  endtask

  // a group of sums as gw_nlu_reduce sends them, with the odd untouched slot at zero
  task automatic new_group();
    int size;
    size = ($urandom_range(0, 3) == 0) ? $urandom_range(1, 8) : $urandom_range(1, 512);
    for (int s = 0; s < size; s++) begin
      sum_item_t item;
      item.set  = group_set;
      item.slot = s;
      item.last = (s == size - 1);
      if ($urandom_range(0, 19) == 0) begin
        item.sum = '0;
        {item.norm, item.recip} = '0;
      end else begin
        item.sum = sum_pool[sum_next];
        {item.norm, item.recip} = sum_pool_expected[sum_next];
        sum_next = (sum_next + 1) % sum_pool.size();
      end
      sum_items.push_back(item);
    end
    group_set = !group_set;
    groups_left--;
  endtask

  task automatic check_fill();
    int r;
    logic [ENTRY_W-1:0] expected;
    r = accepted.pop_front();
    for (int i = 0; i < FILL_MAX; i++) begin
      expected = fill_entries[r*FILL_MAX+i];
      if (!written[i]) begin
        error($sformatf("fill %0d: entry %0d not written", r, i));
      end else if (seen[i] !== expected) begin
        error($sformatf(
              "fill %0d (func %0d): entry %0d is %h, expected %h",
              r,
              fill_reqs[r].func,
              i,
              seen[i],
              expected
              ));
      end
      written[i] = 1'b0;
    end
    if (!twrite.set_ready[fill_reqs[r].tset]) begin
      error($sformatf("fill %0d: set_ready low at done", r));
    end
    if (r == 0 && cycle - fill_start != POINTWISE_FILL_CYCLES) begin
      error($sformatf("first fill took %0d cycles without sums", cycle - fill_start));
    end
    if (fill_reqs[r].func inside {FUNC_SOFTMAX_C, FUNC_SOFTMAX_S}
        && cycle - fill_start != SOFTMAX_FILL_CYCLES) begin
      error($sformatf("softmax fill %0d took %0d cycles", r, cycle - fill_start));
    end
    fill_cycles[fill_reqs[r].func] += cycle - fill_start;
    if (fill_fastest[fill_reqs[r].func] == 0 || cycle - fill_start < fill_fastest[fill_reqs[r].func]) begin
      fill_fastest[fill_reqs[r].func] = cycle - fill_start;
    end
    fill_count[fill_reqs[r].func]++;
    fills_checked++;
  endtask

  always @(negedge clk) begin
    if (rst_n && eval_running) begin
      cycle++;

      // a stalled fill or sum ends the run here, where it would otherwise run to the time-out
      if (twrite.valid || eval_bus.done || recip.res_valid || eval_done
          || (eval_bus.req_valid && eval_bus.req_ready) || (recip.sum_valid && recip.sum_ready)) begin
        eval_idle = 0;
      end else begin
        eval_idle++;
      end
      if (eval_idle == EVAL_IDLE_LIMIT) begin
        error($sformatf(
              "eval: no table write, completion or reciprocal for %0d cycles", EVAL_IDLE_LIMIT));
        $display("FAIL: %0d errors, eval part stalled at cycle %0d", errors, cycle);
        $finish;
      end

      // table writes and completions of this cycle
      if (twrite.valid) begin
        if (accepted.size() == 0) begin
          error("table write without a fill");
        end else begin
          if (twrite.tset != fill_reqs[accepted[0]].tset) error("table write to the wrong set");
          if (written[twrite.index]) error($sformatf("entry %0d written twice", twrite.index));
          written[twrite.index] = 1'b1;
          seen[twrite.index] = twrite.entry;
          writes++;
        end
      end
      if (eval_bus.done) begin
        if (accepted.size() == 0) error("done without a fill");
        else check_fill();
      end

      // reciprocals of this cycle
      if (recip.res_valid) begin
        if (res_expected.size() == 0) begin
          error("reciprocal without a sum");
        end else begin
          sum_item_t item;
          item = res_expected.pop_front();
          if (recip.res_set != item.set || recip.res_slot != SLOT_W'(item.slot)
              || recip.res_last != item.last) begin
            error($sformatf("reciprocal for set %0d slot %0d out of order", item.set, item.slot));
          end else if (item.sum != '0 && {recip.res_norm, recip.res_recip}
                       !== {item.norm, item.recip}) begin
            error($sformatf(
                  "sum %h: e %0d R %h, expected e %0d R %h",
                  item.sum,
                  recip.res_norm,
                  recip.res_recip,
                  item.norm,
                  item.recip
                  ));
          end
          res_checked++;
        end
      end

      // one flush in the middle of a fill, which is then asked for again
      cmd_bus.flush = 1'b0;
      if (!flushed && accepted.size() != 0 && accepted[0] == FLUSH_REQ && writes >= FLUSH_AFTER) begin
        cmd_bus.flush = 1'b1;
        flushed = 1'b1;
        pending.push_front(accepted.pop_front());
        foreach (written[i]) written[i] = 1'b0;
        res_expected.delete();
        sum_items.delete();
        eval_bus.req_valid = 1'b0;
        recip.sum_valid = 1'b0;
        $display("eval: flush at cycle %0d, %0d entries into fill %0d", cycle, writes, FLUSH_REQ);
      end else begin

        // fill requests, each held until taken
        if (!eval_bus.req_valid && pending.size() != 0 && $urandom_range(0, 3) == 0) begin
          eval_bus.req_valid = 1'b1;
          eval_bus.req = fill_reqs[pending[0]];
        end
        if (eval_bus.req_valid && eval_bus.req_ready) begin
          accepted.push_back(pending.pop_front());
          writes = 0;
          fill_start = cycle;
        end

        // sums, valid held until taken, once the first fill has run alone
        if (sum_items.size() == 0 && groups_left > 0 && fills_checked != 0) begin
          if ($urandom_range(0, 99) == 0) new_group();
        end
        if (!recip.sum_valid && sum_items.size() != 0 && $urandom_range(0, 9) < 7) begin
          recip.sum_valid = 1'b1;
          recip.sum_set = sum_items[0].set;
          recip.sum_slot = SLOT_W'(sum_items[0].slot);
          recip.sum_last = sum_items[0].last;
          recip.sum = sum_items[0].sum;
        end
        if (recip.sum_valid && recip.sum_ready) begin
          res_expected.push_back(sum_items.pop_front());
        end
      end
      if (pending.size() == 0 && accepted.size() == 0 && groups_left == 0
          && sum_items.size() == 0 && res_expected.size() == 0 && !recip.sum_valid) begin
        eval_done = 1'b1;
      end
    end
  end

  // drop valid the cycle after a handshake
  always @(posedge clk) begin
    if (eval_bus.req_valid && eval_bus.req_ready) begin
      eval_bus.req_valid <= 1'b0;
    end
    if (recip.sum_valid && recip.sum_ready && !cmd_bus.flush) begin
      recip.sum_valid <= 1'b0;
    end
  end

  task automatic run_eval();
    load_eval_vectors();
    eval_running = 1'b1;
    wait (eval_done);
    repeat (50) @(negedge clk);
    if (fills_checked != fill_reqs.size()) begin
      error($sformatf("%0d of %0d fills completed", fills_checked, fill_reqs.size()));
    end
    if (!flushed) error("the flush never happened");
    $display("eval: %0d table fills compared entry by entry, %0d reciprocals in %0d groups",
             fills_checked, res_checked, GROUPS);
    for (int f = 0; f < 4; f++) begin
      if (fill_count[f] != 0) begin
        $display("eval: function %0d, %0d fills, %0d cycles on average, %0d at the fastest", f,
                 fill_count[f], fill_cycles[f] / fill_count[f], fill_fastest[f]);
      end
    end
  endtask

  initial begin
    if (!$value$plusargs("vectors=%s", dir)) dir = "build/nlu_eval/vectors_s1";
    void'($value$plusargs("error_limit=%d", error_limit));
    rst_n = 1'b0;
    exp_in_valid = 1'b0;
    div_in_valid = 1'b0;
    ratio_in_valid = 1'b0;
    eval_bus.req_valid = 1'b0;
    eval_bus.req = '0;
    recip.sum_valid = 1'b0;
    recip.sum_set = 1'b0;
    recip.sum_slot = '0;
    recip.sum_last = 1'b0;
    recip.sum = '0;
    cmd_bus.flush = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    fork
      run_tables();
      run_exp();
      run_recip();
      run_ratio();
      run_eval();
    join
    repeat (40) @(negedge clk);
    $display("exp: %0d corner and random arguments compared, the domain is sampled", exp_checked);
    $display("recip: %0d mantissas from 2^23 to 2^24-1 and %0d sums compared", mant_checked,
             sum_checked);
    $display("ratio: %0d corner and random cases compared, the domain is sampled", ratio_checked);
    if (exp_checked != exp_sent) error("exp results missing");
    if (mant_checked != MANT_COUNT || sum_checked != div_sent) error("reciprocals missing");
    if (ratio_expected.size() != 0) error("ratio results missing");
    if (errors == 0) $display("PASS");
    else $display("FAIL: %0d errors", errors);
    $finish;
  end

  initial begin
    #(TIMEOUT);
    $display("FAIL: time-out");
    $finish;
  end

endmodule
