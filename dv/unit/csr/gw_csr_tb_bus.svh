  task automatic check(input bit ok, input string what);
    if (!ok) begin
      errors++;
      $display("ERROR at cycle %0d: %s", tb_cycle, what);
    end
  endtask


  // APB requester, called and returning at a falling edge
  task automatic apb_xfer(input bit write, input logic [11:0] addr, input logic [31:0] data,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err,
                          output int waits);
    apb.psel = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite = write;
    apb.paddr = addr;
    apb.pwdata = data;
    apb.pstrb = strb;
    apb.pprot = 3'd0;
    check(!apb.pready, "pready in setup phase");
    @(negedge clk);
    apb.penable = 1'b1;
    waits = 0;
    while (!apb.pready) begin
      check(!apb.pslverr, "pslverr without pready");
      @(negedge clk);
      waits++;
      if (waits > 4 * PUSH_WAIT_MAX) begin
        check(1'b0, "APB transfer hangs");
        break;
      end
    end
    rdata = apb.prdata;
    err   = apb.pslverr;
    @(negedge clk);
    apb.psel = 1'b0;
    apb.penable = 1'b0;
  endtask

  task automatic write_strb(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb);
    logic [31:0] rdata;
    bit err;
    int waits;
    apb_xfer(1'b1, addr, data, strb, rdata, err, waits);
    check(!err, $sformatf("pslverr on write to %03h", addr));
    check(waits == 0, $sformatf("write to %03h took %0d wait states", addr, waits));
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data);
    write_strb(addr, data, 4'hf);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data);
    bit err;
    int waits;
    apb_xfer(1'b0, addr, '0, '0, data, err, waits);
    check(!err, $sformatf("pslverr on read of %03h", addr));
    check(waits == 0, $sformatf("read of %03h took %0d wait states", addr, waits));
  endtask

  task automatic expect_reg(input logic [11:0] addr, input logic [31:0] value,
                            input string what = "");
    logic [31:0] data;
    read(addr, data);
    check(data === value, $sformatf("%s reg %03h read %08h, expected %08h", what, addr, data, value
          ));
  endtask

  task automatic push(output bit refused, output int waits);
    logic [31:0] rdata;
    apb_xfer(1'b1, PUSH, $urandom, 4'($urandom), rdata, refused, waits);
    check(waits <= PUSH_WAIT_MAX, $sformatf("push took %0d wait states", waits));
    push_waits_max = (waits > push_waits_max) ? waits : push_waits_max;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask
