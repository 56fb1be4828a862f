`timescale 1ns / 10ps

module tb_gate_macros;

  localparam integer RF_ADDR_BITS = 5;
  localparam integer RF_DATA_BITS = 46;
  localparam integer RAM_ADDR_BITS = 6;
  localparam integer RAM_DATA_BITS = 256;

  reg clk;
  integer failures;

  // register file
  reg rf_ren;
  reg [RF_ADDR_BITS-1:0] rf_raddr;
  wire [RF_DATA_BITS-1:0] rf_rdata;
  reg rf_wen;
  reg [RF_ADDR_BITS-1:0] rf_waddr;
  reg [RF_DATA_BITS-1:0] rf_wdata;
  reg [RF_DATA_BITS-1:0] rf_wmask;

  // single-port ram
  reg ram_ce;
  reg ram_we;
  reg [RAM_ADDR_BITS-1:0] ram_addr;
  reg [RAM_DATA_BITS-1:0] ram_wdata;
  wire [RAM_DATA_BITS-1:0] ram_rdata;

  fakeregfile_32x46 u_regfile (
      .rclk(clk),
      .ren_in(rf_ren),
      .raddr_in(rf_raddr),
      .rdata_out(rf_rdata),
      .wclk(clk),
      .wen_in(rf_wen),
      .waddr_in(rf_waddr),
      .wdata_in(rf_wdata),
      .wmask_in(rf_wmask)
  );

  fakeram7_64x256 u_ram (
      .clk(clk),
      .ce_in(ram_ce),
      .we_in(ram_we),
      .addr_in(ram_addr),
      .wd_in(ram_wdata),
      .rd_out(ram_rdata)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  task expect_rf;
    input [8*40-1:0] step;
    input [RF_DATA_BITS-1:0] value;
    begin
      if (rf_rdata !== value) begin
        $display("ERROR register file, %0s: read %h, expected %h", step, rf_rdata, value);
        failures = failures + 1;
      end
    end
  endtask

  task expect_ram;
    input [8*40-1:0] step;
    input [RAM_DATA_BITS-1:0] value;
    begin
      if (ram_rdata !== value) begin
        $display("ERROR ram, %0s: read %h, expected %h", step, ram_rdata, value);
        failures = failures + 1;
      end
    end
  endtask

  // inputs change on the falling edge, one operation a cycle
  task rf_cycle;
    input read;
    input [RF_ADDR_BITS-1:0] read_address;
    input write;
    input [RF_ADDR_BITS-1:0] write_address;
    input [RF_DATA_BITS-1:0] data;
    input [RF_DATA_BITS-1:0] mask;
    begin
      @(negedge clk);
      rf_ren = read;
      rf_raddr = read_address;
      rf_wen = write;
      rf_waddr = write_address;
      rf_wdata = data;
      rf_wmask = mask;
      @(negedge clk);
      rf_ren = 1'b0;
      rf_wen = 1'b0;
    end
  endtask

  task rf_read;
    input [RF_ADDR_BITS-1:0] address;
    begin
      rf_cycle(1'b1, address, 1'b0, '0, '0, '0);
    end
  endtask

  task ram_cycle;
    input enable;
    input write;
    input [RAM_ADDR_BITS-1:0] address;
    input [RAM_DATA_BITS-1:0] data;
    begin
      @(negedge clk);
      ram_ce = enable;
      ram_we = write;
      ram_addr = address;
      ram_wdata = data;
      @(negedge clk);
      ram_ce = 1'b0;
      ram_we = 1'b0;
    end
  endtask

  localparam [RF_DATA_BITS-1:0] RF_ONES = {RF_DATA_BITS{1'b1}};
  localparam [RF_DATA_BITS-1:0] RF_UNKNOWN = {RF_DATA_BITS{1'bx}};
  localparam [RF_DATA_BITS-1:0] RF_A = 46'h1234_5678_9abc;
  localparam [RF_DATA_BITS-1:0] RF_B = 46'h0fed_cba9_8765;
  localparam [RAM_DATA_BITS-1:0] RAM_UNKNOWN = {RAM_DATA_BITS{1'bx}};
  localparam [RAM_DATA_BITS-1:0] RAM_A = {8{32'h0123_4567}};
  localparam [RAM_DATA_BITS-1:0] RAM_B = {8{32'h89ab_cdef}};

  initial begin
    failures = 0;
    rf_ren = 1'b0;
    rf_wen = 1'b0;
    rf_raddr = '0;
    rf_waddr = '0;
    rf_wdata = '0;
    rf_wmask = '0;
    ram_ce = 1'b0;
    ram_we = 1'b0;
    ram_addr = '0;
    ram_wdata = '0;

    // register file: unwritten words, writes, masks and the old word on a collision
    rf_read(5'd3);
    expect_rf("unwritten word", RF_UNKNOWN);
    rf_cycle(1'b0, '0, 1'b1, 5'd3, RF_A, RF_ONES);
    rf_cycle(1'b0, '0, 1'b1, 5'd4, RF_B, RF_ONES);
    rf_read(5'd3);
    expect_rf("written word", RF_A);
    rf_cycle(1'b0, '0, 1'b1, 5'd3, RF_B, 46'h0000_ffff_0000);
    rf_read(5'd3);
    expect_rf("masked write", (RF_A & ~46'h0000_ffff_0000) | (RF_B & 46'h0000_ffff_0000));
    rf_cycle(1'b1, 5'd4, 1'b1, 5'd4, RF_A, RF_ONES);
    expect_rf("read of the word being written", RF_B);
    rf_read(5'd4);
    expect_rf("word after that write", RF_A);
    rf_cycle(1'b0, 5'd4, 1'b0, '0, '0, '0);
    expect_rf("output held", RF_A);
    rf_cycle(1'bx, 5'd4, 1'b0, '0, '0, '0);
    expect_rf("unknown read enable", RF_UNKNOWN);

    // register file: unknown write controls
    rf_cycle(1'b0, '0, 1'b1, 5'd8, RF_A, RF_ONES);
    rf_cycle(1'b0, '0, 1'b1, 5'd9, RF_B, RF_ONES);
    rf_cycle(1'b0, '0, 1'b1, 5'd10, RF_A, RF_ONES);
    rf_cycle(1'b0, '0, 1'b0, 5'bxxxxx, RF_B, RF_ONES);
    rf_read(5'd10);
    expect_rf("idle write port, unknown address", RF_A);
    rf_cycle(1'b0, '0, 1'bx, 5'd8, RF_B, RF_ONES);
    rf_read(5'd8);
    expect_rf("unknown write enable", RF_UNKNOWN);
    rf_read(5'd9);
    expect_rf("beside an unknown write enable", RF_B);
    rf_cycle(1'b0, '0, 1'b1, 5'b0100x, RF_A, RF_ONES);
    rf_read(5'd9);
    expect_rf("unknown write address bit", RF_UNKNOWN);
    rf_read(5'd10);
    expect_rf("outside the unknown address", RF_A);

    // ram: unwritten words, writes and unknown controls
    ram_cycle(1'b1, 1'b0, 6'd7, '0);
    expect_ram("unwritten word", RAM_UNKNOWN);
    ram_cycle(1'b1, 1'b1, 6'd7, RAM_A);
    ram_cycle(1'b1, 1'b1, 6'd6, RAM_B);
    ram_cycle(1'b1, 1'b0, 6'd7, '0);
    expect_ram("written word", RAM_A);
    ram_cycle(1'b0, 1'bx, 6'bxxxxxx, RAM_B);
    expect_ram("disabled, output held", RAM_A);
    ram_cycle(1'bx, 1'b0, 6'd6, '0);
    expect_ram("unknown enable on a read", RAM_UNKNOWN);
    ram_cycle(1'b1, 1'b0, 6'd6, '0);
    expect_ram("word after a read with unknown enable", RAM_B);
    ram_cycle(1'bx, 1'b1, 6'd6, RAM_A);
    ram_cycle(1'b1, 1'b0, 6'd6, '0);
    expect_ram("unknown enable on a write", RAM_UNKNOWN);
    ram_cycle(1'b1, 1'b0, 6'd7, '0);
    expect_ram("beside an unknown enable", RAM_A);
    ram_cycle(1'b1, 1'b1, 6'b00011x, RAM_B);
    ram_cycle(1'b1, 1'b0, 6'd7, '0);
    expect_ram("unknown address bit", RAM_UNKNOWN);

    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", failures);
    end
    $finish;
  end

endmodule
