task automatic test_idle();
  bit rd_busy_seen;
  bit wr_busy_seen;
  start_test("idle", 11);
  repeat (3) @(posedge clk);
  if (!ctl.rd_idle || !ctl.wr_idle) fail("not idle after reset");
  add_read(make_read(CLIENT_PARAM, 0, 32'h0000_1000, 256, 1, 256, 8));
  add_write(make_write(0, 32'h0800_0004, 100, 3, 200, 70));
  rd_busy_seen = 0;
  wr_busy_seen = 0;
  while (!all_done()) begin
    @(posedge clk);
    if (!ctl.rd_idle) rd_busy_seen = 1;
    if (!ctl.wr_idle) wr_busy_seen = 1;
  end
  if (!rd_busy_seen || !wr_busy_seen) fail("idle never dropped");
  check_memory('0);
  end_test();
endtask

// every base offset 0..31 against many row lengths and pitches
task automatic test_realign();
  longint unsigned region;
  start_test("realign", 21);
  region = 32'h0100_0000;
  for (int off = 0; off < WORD_BYTES; off++) begin
    for (int n = 0; n < 4; n++) begin
      int unsigned row_bytes;
      int unsigned rows;
      longint unsigned pitch;
      row_bytes = pick_row_bytes();
      rows = rand_range(1, 6);
      case ($urandom % 4)
        0, 1: pitch = row_bytes;
        2: pitch = row_bytes + rand_range(1, 80);
        default: pitch = rand_range(1, row_bytes + 1);
      endcase
      add_read(make_read(client_e'($urandom % 3), LAYER_W'($urandom), region + off, row_bytes,
                         rows, pitch, $urandom));
      region += 64 * rand_range(1, 200) + rows * pitch;
      region &= ~longint'(63);
    end
  end
  wait_done(200000);
  end_test();
endtask

// merged rows, page splits and long rows
task automatic test_merge_split();
  start_test("merge_split", 31);
  add_read(make_read(CLIENT_ACT, 1, 32'h0000_0FF3, 56, 100, 56, 0));
  add_read(make_read(CLIENT_WGT, 2, 32'h0001_0F00, 5000, 1, 5000, 100));
  add_read(make_read(CLIENT_ACT, 3, 32'h0002_0FE1, 70, 5, 4096, 300));
  add_read(make_read(CLIENT_PARAM, 4, 32'h0003_0000, 256, 1, 256, 64));
  add_read(make_read(CLIENT_ACT, 5, 32'h0004_0001, 65535, 1, 65535, 500));
  add_read(make_read(CLIENT_ACT, 6, 32'h0006_0005, 3, 700, 3, 1000));
  add_read(make_read(CLIENT_WGT, 7, 32'h0007_0FFF, 1, 3, 4096, 7));
  add_write(make_write(1, 32'h2000_0FF5, 56, 40, 56, 0));
  add_write(make_write(2, 32'h2001_0F10, 2048, 4, 2048, 64));
  add_write(make_write(3, 32'h2002_0FE1, 70, 5, 4096, 128));
  add_write(make_write(4, 32'h2003_0003, 7, 300, 7, 200));
  add_write(make_write(5, 32'h2004_0FFF, 1, 3, 4096, 300));
  add_write(make_write(6, 32'h2005_0011, 33, 50, 40, 400));
  add_write(make_write(7, 32'h2006_0FF0, 56, 16, 56, 20), 1);
  add_write(make_write(0, 32'h2007_0003, 11, 6, 11, 40), 1);
  add_write(make_write(1, 32'h2008_0000, 40, 3, 100, 12 * OBUF_BANK_WORDS + 7), 1);
  wait_done(300000);
  check_memory('0);
  end_test();
endtask

function automatic longint unsigned add_random_write(longint unsigned cursor, int unsigned max_bytes,
                                                     int unsigned max_rows);
  int unsigned row_bytes;
  int unsigned rows;
  longint unsigned pitch;
  longint unsigned base;
  row_bytes = rand_range(1, max_bytes);
  rows = rand_range(1, max_rows);
  pitch = chance(50) ? row_bytes : row_bytes + rand_range(1, 70);
  base = cursor + rand_range(0, 47);
  add_write(make_write(LAYER_W'($urandom), base, row_bytes, rows, pitch, $urandom));
  return base + rows * pitch + rand_range(0, 40);
endfunction

task automatic test_writes();
  longint unsigned cursor;
  start_test("writes", 41);
  cursor = 32'h0300_0000;
  for (int n = 0; n < 120; n++) begin
    cursor = add_random_write(cursor, (n % 3 == 0) ? 600 : 150, 8);
  end
  for (int n = 0; n < 40; n++) begin
    rd_req_t r;
    r = make_read(client_e'($urandom % 3), LAYER_W'($urandom), 32'h0400_0000 + $urandom % 65536,
                  pick_row_bytes(), rand_range(1, 8), 0, $urandom);
    r.pitch = chance(50) ? ADDR_W'(r.row_bytes) : ADDR_W'(r.row_bytes + rand_range(1, 90));
    add_read(r);
  end
  wait_done(400000);
  check_memory('0);
  end_test();
endtask

// short rows put several rows and partial strobes into one beat
task automatic test_write_strobes();
  longint unsigned cursor;
  start_test("write_strobes", 51);
  cursor = 32'h0500_0000;
  for (int n = 0; n < 200; n++) begin
    cursor = add_random_write(cursor, 40, 12);
  end
  wait_done(400000);
  check_memory('0);
  end_test();
endtask

task automatic check_squashed_bursts(logic [LAYER_W-1:0] layer);
  foreach (mem.ar_log[i]) begin
    if (LAYER_W'(mem.ar_log[i] >> 28) == layer && mem.ar_start[i] >= squash_cycle + 1) begin
      fail($sformatf("AR %0h of a squashed layer offered in cycle %0d, squash in %0d",
                     mem.ar_log[i], mem.ar_start[i], squash_cycle));
    end
  end
  foreach (mem.aw_log[i]) begin
    if (LAYER_W'(mem.aw_log[i] >> 28) == layer && mem.aw_start[i] >= squash_cycle + 1) begin
      fail($sformatf("AW %0h of a squashed layer offered in cycle %0d, squash in %0d",
                     mem.aw_log[i], mem.aw_start[i], squash_cycle));
    end
  end
  foreach (mem.w_log_addr[i]) begin
    if (LAYER_W'(mem.w_log_addr[i] >> 28) == layer && mem.w_log_start[i] >= squash_cycle + 1
        && mem.w_log_strobed[i]) begin
      fail($sformatf("strobed W beat %0h of a squashed layer", mem.w_log_addr[i]));
    end
  end
endtask

task automatic set_squash(logic [LAYER_W-1:0] layer);
  ctl.squash[layer] <= 1'b1;
  foreach (sinks[c]) sinks[c].squashed[layer] = 1'b1;
endtask

task automatic test_read_squash();
  start_test("read_squash", 61);
  check_bursts = 0;
  add_read(make_read(CLIENT_ACT, 1, 32'h1000_0003, 512, 40, 512, 0));
  add_read(make_read(CLIENT_WGT, 3, 32'h3000_0010, 1152, 1, 1152, 0));
  add_read(make_read(CLIENT_ACT, 1, 32'h1010_0000, 300, 20, 301, 100));
  add_read(make_read(CLIENT_PARAM, 3, 32'h3001_0000, 256, 1, 256, 8));
  add_read(make_read(CLIENT_ACT, 3, 32'h3002_0005, 56, 30, 56, 200));
  add_read(make_read(CLIENT_ACT, 1, 32'h1020_0000, 100, 10, 100, 400));
  add_read(make_read(CLIENT_ACT, 3, 32'h3003_0009, 90, 10, 100, 500));
  while (mem.r_beats < 40) @(posedge clk);
  set_squash(1);
  wait_done(200000);
  check_squashed_bursts(1);
  $display("  dropped %0d act words of the squashed layer", sinks[CLIENT_ACT].dropped);
  end_test();
endtask

task automatic test_write_squash();
  start_test("write_squash", 71);
  check_bursts = 0;
  buffer.ready_percent = 100;
  add_write(make_write(2, 32'h2000_0000, 1000, 16, 1000, 0));
  add_write(make_write(1, 32'h1000_0007, 1024, 16, 1024, 100));
  add_write(make_write(2, 32'h2010_0000, 300, 4, 400, 200));
  add_write(make_write(1, 32'h1010_0000, 200, 8, 200, 300));
  add_write(make_write(2, 32'h2020_0001, 64, 8, 64, 400));
  add_read(make_read(CLIENT_ACT, 2, 32'h2030_0000, 128, 4, 128, 0));
  while (!(mem.aw_q.size() != 0 && LAYER_W'(mem.aw_q[0].addr >> 28) == 1 && mem.aw_q[0].beat >= 3))
    @(posedge clk);
  set_squash(1);
  wait_done(200000);
  check_squashed_bursts(1);
  if (mem.strobe_off_beats == 0) fail("no beat was sent with strobes off");
  check_memory(8'b0000_0010);
  $display("  %0d beats sent with strobes off", mem.strobe_off_beats);
  end_test();
endtask

task automatic test_errors_rd_wr();
  start_test("errors", 81);
  mem.ranges.push_back('{64'h5000_0100, 64'h5000_0140, RESP_SLVERR, 1, 0});
  mem.ranges.push_back('{64'h5000_2000, 64'h5000_2000, RESP_DECERR, 1, 0});
  mem.ranges.push_back('{64'h5000_4005, 64'h5000_4005, RESP_SLVERR, 1, 0});
  mem.ranges.push_back('{64'h6000_0300, 64'h6000_0310, RESP_SLVERR, 0, 1});
  mem.ranges.push_back('{64'h6000_1000, 64'h6000_10FF, RESP_DECERR, 0, 1});
  add_read(make_read(CLIENT_ACT, 5, 32'h5000_0000, 1000, 1, 1000, 0));
  add_read(make_read(CLIENT_WGT, 5, 32'h5000_1F05, 300, 3, 301, 0));
  add_read(make_read(CLIENT_ACT, 5, 32'h5000_3FF0, 40, 20, 40, 100));
  add_read(make_read(CLIENT_PARAM, 5, 32'h5000_8000, 256, 1, 256, 0));
  add_write(make_write(6, 32'h6000_0000, 900, 2, 900, 0));
  add_write(make_write(6, 32'h6000_0F00, 100, 4, 128, 100));
  add_write(make_write(6, 32'h6000_4000, 100, 4, 128, 200));
  add_write(make_write(6, 32'h6000_0FF0, 8, 2, 4096, 300));
  wait_done(200000);
  check_memory('0);
  check_errors();
  end_test();
endtask

task automatic test_reset_traffic();
  longint unsigned cursor;
  start_test("reset_in_traffic", 91);
  cursor = 32'h0700_0000;
  for (int n = 0; n < 20; n++) begin
    cursor = add_random_write(cursor, 600, 4);
    add_read(make_read(client_e'($urandom % 3), 0, 32'h0710_0000 + $urandom % 65536, 500,
                       rand_range(1, 4), 512, $urandom));
  end
  repeat (700) @(posedge clk);
  if (mem.r_beats == 0 || mem.w_beats == 0) fail("no traffic before the reset");
  $display("%-24s reset after %0d R and %0d W beats", test_name, mem.r_beats, mem.w_beats);

  // the models lose their state with the block, then traffic starts in the first cycle
  start_test("after_reset", 92);
  rd_drv.gap_percent = 0;
  wr_drv.gap_percent = 0;
  add_read(make_read(CLIENT_ACT, 0, 32'h0720_0011, 200, 3, 250, 0));
  add_write(make_write(0, 32'h0730_0005, 200, 3, 250, 0));
  wait_done(100000);
  check_memory('0);
  end_test();
endtask

task automatic test_perf();
  real r_util;
  real w_util;
  longint unsigned cursor;

  start_test("perf_linear_read", 101);
  foreach (sinks[c]) sinks[c].ready_percent = 100;
  rd_drv.gap_percent = 0;
  for (int n = 0; n < 4; n++) begin
    add_read(make_read(CLIENT_WGT, 0, 32'h0900_0000 + n * 65536, 4096, 16, 4096, 0));
  end
  wait_done(400000);
  r_util = real'(mem.r_beats) / real'(mem.last_r - mem.first_r + 1);
  $display("  R utilization %0.1f%% over %0d beats", 100.0 * r_util, mem.r_beats);
  if (mem.rd_outstanding_max != RD_OUTSTANDING) fail("read outstanding limit not reached");
  end_test();

  start_test("perf_dw_read", 102);
  foreach (sinks[c]) sinks[c].ready_percent = 100;
  rd_drv.gap_percent = 0;
  for (int c = 0; c < 64; c++) begin
    for (int run = 0; run < 56; run += 14) begin
      add_read(make_read(CLIENT_ACT, 0, 32'h0A00_0000 + c * 56 * 56 + run * 56, 56, 14, 56,
                         c * 200 + run * 2));
    end
  end
  wait_done(400000);
  r_util = real'(mem.r_beats) / real'(mem.last_r - mem.first_r + 1);
  $display("  R utilization %0.1f%% over %0d beats", 100.0 * r_util, mem.r_beats);
  end_test();

  start_test("perf_dense_write", 103);
  buffer.ready_percent = 100;
  buffer.lat_min = 1;
  buffer.lat_max = 2;
  wr_drv.gap_percent = 0;
  cursor = 32'h0B00_0000;
  for (int n = 0; n < 64; n++) begin
    add_write(make_write(0, cursor, 56, 8, 56, n * 16));
    cursor += 56 * 8;
  end
  wait_done(400000);
  w_util = real'(mem.w_beats) / real'(mem.last_w - mem.first_w + 1);
  $display("  W utilization %0.1f%% over %0d beats", 100.0 * w_util, mem.w_beats);
  if (mem.wr_outstanding_max != WR_OUTSTANDING) fail("write outstanding limit not reached");
  check_memory('0);
  end_test();

  start_test("perf_784_write", 105);
  buffer.ready_percent = 100;
  buffer.lat_min = 1;
  buffer.lat_max = 2;
  wr_drv.gap_percent = 0;
  cursor = 32'h0E00_0000;
  for (int n = 0; n < 64; n++) begin
    add_write(make_write(0, cursor, 56, 14, 56, n * 32));
    cursor += 56 * 14;
  end
  wait_done(400000);
  w_util = real'(mem.w_beats) / real'(mem.last_w - mem.first_w + 1);
  $display("  W utilization %0.1f%% over %0d beats", 100.0 * w_util, mem.w_beats);
  check_memory('0);
  end_test();

  start_test("perf_slot_write", 104);
  buffer.ready_percent = 100;
  buffer.lat_min = 1;
  buffer.lat_max = 2;
  wr_drv.gap_percent = 0;
  cursor = 32'h0C00_0000;
  for (int n = 0; n < 64; n++) begin
    add_write(make_write(0, cursor, 56, 18, 56, n * 16));
    cursor += 56 * 18;
  end
  wait_done(400000);
  w_util = real'(mem.w_beats) / real'(mem.last_w - mem.first_w + 1);
  $display("  W utilization %0.1f%% over %0d beats", 100.0 * w_util, mem.w_beats);
  check_memory('0);
  end_test();
  buffer.lat_max = 4;
endtask

// requests of a layer squashed before they start still report, after earlier reads return
task automatic test_squash_queued();
  start_test("squash_queued", 111);
  check_bursts = 0;
  buffer.lat_min = 20;
  buffer.lat_max = 40;
  wr_drv.gap_percent = 0;
  rd_drv.gap_percent = 0;
  ctl.squash[1] <= 1'b1;
  foreach (sinks[c]) sinks[c].squashed[1] = 1'b1;
  repeat (2) @(posedge clk);
  for (int n = 0; n < 6; n++) begin
    add_write(make_write(2, 32'h2000_0000 + n * 4096, 500, 2, 600, n * 64));
    add_write(make_write(1, 32'h1000_0000 + n * 4096, 300, 3, 300, n * 64));
    add_read(make_read(CLIENT_ACT, 1, 32'h1100_0000 + n * 4096, 400, 2, 512, n * 64));
    add_read(make_read(CLIENT_ACT, 2, 32'h2100_0000 + n * 4096, 400, 2, 512, n * 64));
  end
  wait_done(200000);
  foreach (mem.ar_log[i]) begin
    if (mem.ar_log[i] >> 28 == 1) fail($sformatf("AR %0h of a squashed layer", mem.ar_log[i]));
  end
  foreach (mem.aw_log[i]) begin
    if (mem.aw_log[i] >> 28 == 1) fail($sformatf("AW %0h of a squashed layer", mem.aw_log[i]));
  end
  check_memory(8'b0000_0010);
  end_test();
  buffer.lat_min = 1;
  buffer.lat_max = 4;
endtask

// short dense rows on and across 4 KiB boundaries, back to back
task automatic test_page_rows();
  start_test("page_rows", 121);
  rd_drv.gap_percent = 0;
  add_read(make_read(CLIENT_ACT, 0, 32'h1000_1000, 4, 3, 4, 0));
  add_read(make_read(CLIENT_ACT, 0, 32'h1000_2FFF, 3, 2, 3, 8));
  add_read(make_read(CLIENT_ACT, 0, 32'h1000_3FFD, 3, 4, 3, 16));
  add_read(make_read(CLIENT_ACT, 0, 32'h1000_4FF0, 16, 2, 16, 24));
  add_read(make_read(CLIENT_ACT, 0, 32'h1000_5FEF, 1, 40, 1, 32));
  for (int n = 0; n < 8; n++) begin
    add_read(make_read(client_e'(n % 3), 0, 32'h1001_0000 + n * 4096, 4, 3, 4, 64 + n * 4));
    add_read(make_read(client_e'(n % 3), 0, 32'h1002_0FFF + n * 4096, 3, 3, 3, 100 + n * 4));
  end
  wait_done(50000);
  end_test();

  // merged rows that end inside a beat already sent with a page or burst limit
  start_test("page_rows_tail", 122);
  rd_drv.gap_percent = 0;
  for (int k = 1; k <= 24; k++) begin
    for (int bytes = 1; bytes <= 5; bytes++) begin
      add_read(make_read(client_e'(k % 3), 0, 32'h1100_0000 + (k * 8 + bytes) * 4096 - k, bytes,
                         rand_range(1, 8), bytes, (k * 8 + bytes) * 4));
    end
  end
  for (int rows = 120; rows <= 136; rows++) begin
    add_read(make_read(CLIENT_ACT, 0, 32'h1200_0000 + rows * 4096, 4, rows, 4, 0));
    add_read(make_read(CLIENT_WGT, 0, 32'h1300_0000 + rows * 4096 + 3, 3, rows, 3, 0));
  end
  wait_done(100000);
  end_test();

  // pitched input rows gathered across channel planes
  start_test("pitched_rows", 123);
  rd_drv.gap_percent = 0;
  for (int r = 0; r < 9; r++) begin
    add_read(make_read(CLIENT_ACT, 0, 32'h1000_C682 + r * 38, 11, 19, 342, r * 19));
  end
  add_read(make_read(CLIENT_ACT, 0, 32'h1000_C682, 11, 9, 38, 200));
  for (int c = 0; c < 19; c++) begin
    add_read(make_read(CLIENT_ACT, 0, 32'h1000_C682 + c * 342, 11, 9, 38, 300 + c * 9));
  end
  wait_done(100000);
  end_test();
endtask

// merged writes whose length is rows times row bytes, near and across 4 KiB boundaries
task automatic test_write_ranges();
  int unsigned row_counts[$] = '{1, 2, 3, 7, 8, 9, 15, 16, 17, 255, 256, 511, 513, 1023};
  longint unsigned cursor;
  start_test("write_ranges", 131);
  wr_drv.gap_percent = 0;
  cursor = 32'h0D00_0000;
  foreach (row_counts[i]) begin
    int unsigned bytes;
    bytes = (row_counts[i] > 100) ? rand_range(1, 5) : rand_range(1, 70);
    add_write(make_write(LAYER_W'(i), cursor + 4096 - rand_range(0, 40), bytes, row_counts[i],
                         bytes, $urandom));
    cursor += 4096 * (2 + row_counts[i] * bytes / 4096);
  end
  for (int n = 0; n < 40; n++) begin
    add_write(make_write(0, cursor + 4096 - 2, 4, 3, 4, n * 4));
    add_write(make_write(0, cursor + 8192, 4, 3, 4, n * 4 + 1));
    cursor += 3 * 4096;
  end
  wait_done(200000);
  check_memory('0);
  end_test();
endtask


// reads of a 1x1 layer over a pitched 11x9 input with 19 channels, as issued by gw_seq
task automatic test_pitched_layer();
  start_test("pitched_layer", 124);
  add_read(make_read(CLIENT_PARAM, 6, 32'h1000_e951, 256, 1, 256, 0));
  add_read(make_read(CLIENT_WGT, 6, 32'h1000_dfbe, 1152, 1, 1152, 549));
  add_read(make_read(CLIENT_PARAM, 6, 32'h1000_ea51, 256, 1, 256, 8));
  add_read(make_read(CLIENT_WGT, 6, 32'h1000_e43e, 1152, 1, 1152, 585));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_c682, 11, 1, 38, 456));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_c7d8, 11, 1, 38, 465));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_c92e, 11, 1, 38, 474));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_ca84, 11, 1, 38, 483));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_cbda, 11, 1, 38, 492));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_cd30, 11, 1, 38, 501));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_ce86, 11, 1, 38, 510));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_cfdc, 11, 1, 38, 519));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d132, 11, 1, 38, 528));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d288, 11, 1, 38, 537));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d3de, 11, 1, 38, 546));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d534, 11, 1, 38, 555));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d68a, 11, 1, 38, 564));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d7e0, 11, 1, 38, 573));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d936, 11, 1, 38, 582));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_da8c, 11, 1, 38, 591));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_dbe2, 11, 1, 38, 600));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_dd38, 11, 1, 38, 609));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_de8e, 11, 1, 38, 618));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_c6a8, 11, 2, 38, 457));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_c7fe, 11, 2, 38, 466));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_c954, 11, 2, 38, 475));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_caaa, 11, 2, 38, 484));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_cc00, 11, 2, 38, 493));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_cd56, 11, 2, 38, 502));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_ceac, 11, 2, 38, 511));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d002, 11, 2, 38, 520));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d158, 11, 2, 38, 529));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d2ae, 11, 2, 38, 538));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d404, 11, 2, 38, 547));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d55a, 11, 2, 38, 556));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d6b0, 11, 2, 38, 565));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d806, 11, 2, 38, 574));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d95c, 11, 2, 38, 583));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_dab2, 11, 2, 38, 592));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_dc08, 11, 2, 38, 601));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_dd5e, 11, 2, 38, 610));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_deb4, 11, 2, 38, 619));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_c6f4, 11, 4, 38, 459));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_c84a, 11, 4, 38, 468));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_c9a0, 11, 4, 38, 477));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_caf6, 11, 4, 38, 486));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_cc4c, 11, 4, 38, 495));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_cda2, 11, 4, 38, 504));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_cef8, 11, 4, 38, 513));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d04e, 11, 4, 38, 522));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d1a4, 11, 4, 38, 531));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d2fa, 11, 4, 38, 540));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d450, 11, 4, 38, 549));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d5a6, 11, 4, 38, 558));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d6fc, 11, 4, 38, 567));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d852, 11, 4, 38, 576));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d9a8, 11, 4, 38, 585));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_dafe, 11, 4, 38, 594));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_dc54, 11, 4, 38, 603));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_ddaa, 11, 4, 38, 612));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_df00, 11, 4, 38, 621));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_c78c, 11, 2, 38, 463));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_c8e2, 11, 2, 38, 472));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_ca38, 11, 2, 38, 481));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_cb8e, 11, 2, 38, 490));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_cce4, 11, 2, 38, 499));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_ce3a, 11, 2, 38, 508));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_cf90, 11, 2, 38, 517));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d0e6, 11, 2, 38, 526));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d23c, 11, 2, 38, 535));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d392, 11, 2, 38, 544));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d4e8, 11, 2, 38, 553));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d63e, 11, 2, 38, 562));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d794, 11, 2, 38, 571));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_d8ea, 11, 2, 38, 580));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_da40, 11, 2, 38, 589));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_db96, 11, 2, 38, 598));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_dcec, 11, 2, 38, 607));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_de42, 11, 2, 38, 616));
  add_read(make_read(CLIENT_ACT, 6, 32'h1000_df98, 11, 2, 38, 625));
  wait_done(100000);
  end_test();
endtask

// a memory whose AWREADY waits for W, as AXI4 allows, with WREADY and ARREADY free
task automatic test_aw_waits_for_w();
  longint unsigned cursor;
  start_test("aw_waits_for_w", 141);
  mem.aw_waits_for_w = 1;
  cursor = 32'h0F00_0000;
  for (int n = 0; n < 40; n++) begin
    cursor = add_random_write(cursor, (n % 4 == 0) ? 1200 : 120, 6);
  end
  for (int n = 0; n < 10; n++) begin
    add_read(make_read(client_e'($urandom % 3), LAYER_W'($urandom), 32'h0F80_0000 + n * 4096,
                       pick_row_bytes(), rand_range(1, 4), 512, $urandom));
  end
  wait_done(100000);
  check_memory('0);
  $display("  %0d W beats and %0d whole bursts taken before their AW", mem.early_beats,
           mem.early_bursts);
  if (mem.early_bursts == 0) fail("no W burst ended before its AW");
  end_test();

  // a write error and a squash while W runs ahead of its AW
  start_test("aw_waits_for_w_squash", 142);
  mem.aw_waits_for_w = 1;
  check_bursts = 0;
  buffer.ready_percent = 100;
  mem.ranges.push_back('{64'h6000_0300, 64'h6000_0310, RESP_SLVERR, 0, 1});
  add_write(make_write(6, 32'h6000_0000, 900, 2, 900, 0));
  add_write(make_write(1, 32'h1000_0007, 1024, 16, 1024, 100));
  add_write(make_write(2, 32'h2010_0000, 300, 4, 400, 200));
  add_write(make_write(1, 32'h1010_0000, 200, 8, 200, 300));
  add_write(make_write(6, 32'h6001_0000, 64, 8, 64, 400));
  while (mem.aw_log.size() < 6 && cycle - test_start < 20000) @(posedge clk);
  set_squash(1);
  wait_done(100000);
  check_squashed_bursts(1);
  check_memory(8'b0000_0010);
  check_errors();
  end_test();
endtask
