module tb_acc_buf;
  import gw_pkg::*;

  localparam int LATENCY = 4;
  localparam int RANDOM_BANDS = 400;

  typedef logic [LANES-1:0][ACC_W-1:0] pixel_t;

  typedef enum int {
    SUMS_SMALL,
    SUMS_WIDE,
    SUMS_EDGE
  } sums_e;

  typedef struct {
    pixel_t acc;
    beat_tag_t tag;
    longint cycle;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  int checked = 0;
  int beats = 0;

  gw_lane_if lane ();
  gw_acc_if acc ();

  gw_acc_buf u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .lane (lane.sink),
      .acc  (acc.source)
  );

  always #1 clk = !clk;

  always @(posedge clk) cycle <= cycle + 1;

  // behavioural accumulator store
  class acc_model;
    longint store[ACC_PIXELS][LANES];
    expect_t pending[$];

    function automatic void beat(pixel_t sum, beat_tag_t tag, longint at);
      expect_t item;
      for (int l = 0; l < LANES; l++) begin
        longint value = longint'($signed(sum[l]));
        if (tag.first_pass) begin
          store[tag.pixel][l] = value;
        end else begin
          store[tag.pixel][l] += value;
        end
        if (store[tag.pixel][l] > 64'sh7fff_ffff || store[tag.pixel][l] < -64'sh8000_0000) begin
          $fatal(1, "stimulus overflows the accumulator at pixel %0d lane %0d", tag.pixel, l);
        end
        item.acc[l] = ACC_W'(store[tag.pixel][l]);
      end
      if (tag.last_pass) begin
        item.tag   = tag;
        item.cycle = at;
        pending.push_back(item);
      end
    endfunction
  endclass

  acc_model model = new();

  // pass sums for one band, kept per pixel and lane so that edge values stay in range
  function automatic logic [ACC_W-1:0] pass_sum(sums_e mode, int passes, logic negative);
    longint limit;
    longint value;
    int shift;
    case (mode)
      SUMS_SMALL: value = longint'($signed(16'($urandom)));
      SUMS_WIDE: begin
        shift = (passes <= 1) ? 0 : (passes <= 2) ? 1 : (passes <= 4) ? 2 : 3;
        value = longint'($signed($urandom)) >>> shift;
      end
      default: begin
        if (negative) begin
          limit = 64'sh8000_0000 / passes;
          value = -limit + longint'($urandom_range(0, 3));
          if (passes == 1 && $urandom_range(0, 1) == 1) value = -limit;
        end else begin
          limit = 64'sh7fff_ffff / passes;
          value = limit - longint'($urandom_range(0, 3));
          if (passes == 1 && $urandom_range(0, 1) == 1) value = limit;
        end
      end
    endcase
    return ACC_W'(value);
  endfunction

  task automatic idle(int count);
    repeat (count) begin
      @(posedge clk);
      lane.valid <= 1'b0;
    end
  endtask

  task automatic run_band(int pixels, int passes, int gap_percent, int gap_max, sums_e mode,
                          int stop = -1);
    logic [LANES-1:0] negative[];
    beat_tag_t tag;
    pixel_t sum;
    negative = new[pixels];
    for (int p = 0; p < pixels; p++) negative[p] = LANES'({$urandom, $urandom});
    for (int pass = 0; pass < passes; pass++) begin
      for (int p = 0; p < pixels; p++) begin
        if (pass * pixels + p == stop) return;
        if ($urandom_range(1, 100) <= gap_percent) idle($urandom_range(1, gap_max));
        tag = beat_tag_t'($bits(beat_tag_t)'({$urandom, $urandom}));
        tag.first_pass = (pass == 0);
        tag.last_pass = (pass == passes - 1);
        tag.pixel = PIX_W'(p);
        for (int l = 0; l < LANES; l++) sum[l] = pass_sum(mode, passes, negative[p][l]);
        @(posedge clk);
        lane.valid <= 1'b1;
        lane.tag   <= tag;
        {lane.sum} <= sum;
        model.beat(sum, tag, cycle + 1);
        beats++;
      end
    end
  endtask

  // design corners reached
  int held_writes = 0;
  int tail_reads = 0;
  int result_bypass = 0;
  int build_bypass = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      held_writes += int'(u_dut.pend_dirty && u_dut.rd_en);
      tail_reads += int'(u_dut.c_valid && u_dut.c_tail && !u_dut.c_tag.first_pass);
      result_bypass += int'(u_dut.c_valid && u_dut.c_sel_result && !u_dut.c_tag.first_pass);
      build_bypass += int'(u_dut.c_valid && u_dut.c_sel_build && !u_dut.c_tag.first_pass);
    end
  end

  // reset in the middle of a band, with the next band starting in the first cycle after it
  int resets = 0;

  task automatic reset_in_band();
    int pixels = $urandom_range(1, 64);
    int passes = $urandom_range(2, 5);
    int hold = $urandom_range(1, 3);
    int next_pixels = $urandom_range(1, ACC_PIXELS);
    int next_passes = $urandom_range(1, 5);
    sums_e next_mode = sums_e'($urandom_range(0, 2));
    longint reset_cycle;
    expect_t kept[$];
    run_band(pixels, passes, 20, 2, SUMS_WIDE, $urandom_range(1, pixels * passes - 1));
    repeat ($urandom_range(0, 2)) idle(1);

    @(posedge clk);
    lane.valid <= 1'b0;
    rst_n <= 1'b0;
    reset_cycle = cycle + 1;

    // the monitor skips the edge that samples the reset, so an output due there is dropped too
    foreach (model.pending[i]) begin
      if (model.pending[i].cycle + LATENCY < reset_cycle) kept.push_back(model.pending[i]);
    end
    model.pending = kept;
    repeat (hold - 1) @(posedge clk);
    fork
      begin
        @(posedge clk);
        rst_n <= 1'b1;
      end
    join_none
    resets++;
    run_band(next_pixels, next_passes, 0, 1, next_mode);
  endtask

  bit reset_held = 0;

  always @(posedge clk) reset_held <= !rst_n;

  always @(posedge clk) begin
    if (!rst_n && reset_held && acc.valid) begin
      $display("ERROR: output valid during reset at cycle %0d", cycle);
      errors++;
    end
  end

  // output check
  always @(posedge clk) begin
    expect_t item;
    if (rst_n && acc.valid) begin
      if (model.pending.size() == 0) begin
        $display("ERROR: unexpected output at cycle %0d", cycle);
        errors++;
      end else begin
        item = model.pending.pop_front();
        if (acc.acc !== item.acc || acc.tag !== item.tag || cycle != item.cycle + LATENCY) begin
          $display("ERROR: pixel %0d: got %h tag %h at %0d, expected %h tag %h at %0d",
                   item.tag.pixel, acc.acc, acc.tag, cycle, item.acc, item.tag,
                   item.cycle + LATENCY);
          errors++;
        end
        checked++;
      end
    end
  end

  initial begin
    int pixels;
    int passes;
    int small_counts[] = '{1, 2, 3, 4, 5, 7, 9, 33, 63};
    if (!$value$plusargs("seed=%d", pixels)) pixels = 1;
    void'($urandom(pixels));
    lane.valid = 1'b0;
    lane.tag   = '0;
    lane.sum   = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    idle(2);

    // directed sizes, back to back and with gaps
    foreach (small_counts[i]) begin
      for (int pass_count = 1; pass_count <= 5; pass_count++) begin
        run_band(small_counts[i], pass_count, 0, 1, SUMS_WIDE);
        run_band(small_counts[i], pass_count, 30, 3, SUMS_SMALL);
        run_band(small_counts[i], pass_count, 0, 1, SUMS_EDGE);
      end
    end
    run_band(ACC_PIXELS, 5, 0, 1, SUMS_EDGE);
    run_band(ACC_PIXELS - 1, 4, 0, 1, SUMS_WIDE);
    run_band(ACC_PIXELS - 1, 3, 5, 2, SUMS_EDGE);
    run_band(ACC_PIXELS, 2, 20, 4, SUMS_WIDE);

    // random bands
    for (int band = 0; band < RANDOM_BANDS; band++) begin
      case ($urandom_range(
          0, 3
      ))
        0: pixels = $urandom_range(1, 8);
        1: pixels = $urandom_range(1, 64);
        2: pixels = 2 * $urandom_range(1, 50) + 1;
        default: pixels = $urandom_range(1, ACC_PIXELS);
      endcase
      if (pixels > ACC_PIXELS) pixels = ACC_PIXELS - 1;
      passes = $urandom_range(1, 5);
      run_band(pixels, passes, $urandom_range(0, 2) * 20, $urandom_range(1, 4),
               sums_e'($urandom_range(0, 2)));
      if (band % 20 == 10) reset_in_band();
    end

    idle(LATENCY + 4);
    if (model.pending.size() != 0) begin
      $display("ERROR: %0d outputs missing", model.pending.size());
      errors++;
    end
    $display("cover held_writes %0d tail_reads %0d result_bypass %0d build_bypass %0d resets %0d",
             held_writes, tail_reads, result_bypass, build_bypass, resets);
    if (held_writes == 0 || tail_reads == 0 || result_bypass == 0 || build_bypass == 0
        || resets == 0) begin
      $display("ERROR: a design corner was not reached");
      errors++;
    end
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS: %0d beats, %0d outputs checked", beats, checked);
    $finish;
  end

endmodule
