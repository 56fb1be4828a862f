  // staging and records
  int next_layer;
  stage_t stage;

  task automatic write_stage(input stage_t s);
    for (int i = 0; i < STAGE_WORDS; i++) begin
      write(D_IN_BASE + 12'(4 * i), s[i]);
    end
    stage = s;
  endtask

  task automatic status_slots(output int slots, output bit blocked);
    logic [31:0] status;
    logic [31:0] err;
    read(STATUS, status);
    read(ERR_STATUS, err);
    slots   = int'(status[7:4]) + int'(status[11:8]);
    blocked = status[1] || (err != 0);
  endtask


  task automatic pop_all();
    logic [31:0] data;
    read(REC_INFO, data);
    while (data[31]) begin
      check_record();
      read(REC_INFO, data);
    end
  endtask

  task automatic wait_quiet(input int limit = 20000);
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      idle(4);
      read(STATUS, status);
      polls++;
    end while ((status[7:4] != 0 || status[1]) && polls < limit);
    check(polls < limit, "block never went quiet");
  endtask

  task automatic clear_errors();
    write(ERR_STATUS, 32'hffff_ffff);
    write(IRQ_STATUS, 32'hffff_ffff);
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      check(!apb.pready, "pready in reset");
    end
    rst_n = 1'b1;
    expect_desc.delete();
    expect_record.delete();
    next_layer = 0;
  endtask

