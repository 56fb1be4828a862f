// a read with its own store step, one row of a request every step words
function automatic rd_req_t make_stepped_read(client_e client, logic [LAYER_W-1:0] layer,
                                              longint unsigned base, int unsigned row_bytes,
                                              int unsigned rows, longint unsigned pitch,
                                              int unsigned dest, int unsigned step);
  rd_req_t r;
  r = make_read(client, layer, base, row_bytes, rows, pitch, dest);
  r.store_step = STORE_AW'(step);
  return r;
endfunction

task automatic test_store_step();
  start_test("store_step", 41);

  // one input row of 16 channels of a row-interleaved tile across a page, lines 14 words apart
  // from near the end of the store
  add_read(make_stepped_read(CLIENT_ACT, 1, 32'h0000_1F90, 56, 16, 56, 4090, 14));

  // rows shorter than a word from an odd byte, then the next request with another step
  add_read(make_stepped_read(CLIENT_ACT, 2, 32'h0001_0005, 20, 40, 20, 100, 3));
  add_read(make_stepped_read(CLIENT_ACT, 2, 32'h0001_0325, 20, 40, 20, 101, 5));

  // 512 one-byte channels of a width-1 map, wrapping the store
  add_read(make_stepped_read(CLIENT_ACT, 3, 32'h0002_0FF1, 1, 512, 1, 3500, 2));

  // rows apart in memory with a step wider than a row
  add_read(make_stepped_read(CLIENT_ACT, 4, 32'h0003_0011, 70, 4, 200, 10, 7));

  // a single row ignores the step
  add_read(make_stepped_read(CLIENT_WGT, 5, 32'h0004_0000, 1152, 1, 1152, 36, 0));
  add_read(make_stepped_read(CLIENT_PARAM, 6, 32'h0005_0100, 256, 1, 256, 56, 4095));

  // the same row-wise read repeated while others queue behind it
  for (int i = 0; i < 8; i++) begin
    add_read(make_stepped_read(CLIENT_ACT, LAYER_W'(i), 32'h0006_0000 + i * 896, 56, 16, 56,
                               i * 2, 32));
  end
  wait_done(200000);
  end_test();
endtask
