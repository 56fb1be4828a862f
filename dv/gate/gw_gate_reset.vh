  localparam integer RESET_CYCLES = 16;
  localparam integer IDLE_CYCLES = 32;

  reg clk;
  reg rst_n;

  // apb
  reg [11:0] paddr;
  reg psel;
  reg penable;
  reg pwrite;
  reg [31:0] pwdata;
  reg [3:0] pstrb;
  reg [2:0] pprot;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;

  // axi inputs
  reg m_axi_awready;
  reg m_axi_wready;
  reg [3:0] m_axi_bid;
  reg [1:0] m_axi_bresp;
  reg m_axi_bvalid;
  reg m_axi_arready;
  reg [3:0] m_axi_rid;
  reg [127:0] m_axi_rdata;
  reg [1:0] m_axi_rresp;
  reg m_axi_rlast;
  reg m_axi_rvalid;

  // axi outputs
  wire [3:0] m_axi_awid;
  wire [31:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_awlock;
  wire [3:0] m_axi_awcache;
  wire [2:0] m_axi_awprot;
  wire [3:0] m_axi_awqos;
  wire m_axi_awvalid;
  wire [127:0] m_axi_wdata;
  wire [15:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire [3:0] m_axi_arid;
  wire [31:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_arlock;
  wire [3:0] m_axi_arcache;
  wire [2:0] m_axi_arprot;
  wire [3:0] m_axi_arqos;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire irq_done;
  wire irq_error;

  integer failures;
  integer cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  task check_known;
    input [8*16-1:0] phase;
    begin
      if (^{pready, pslverr, prdata} === 1'bx) begin
        $display("%0s cycle %0d: APB response unknown, pready %b pslverr %b prdata %h", phase, cycle,
                 pready, pslverr, prdata);
        failures = failures + 1;
      end
      if (^{m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, m_axi_bready, m_axi_rready} === 1'bx) begin
        $display("%0s cycle %0d: AXI valid or ready unknown, awvalid %b wvalid %b arvalid %b bready %b rready %b",
                 phase, cycle, m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, m_axi_bready, m_axi_rready);
        failures = failures + 1;
      end
      if (^{irq_done, irq_error} === 1'bx) begin
        $display("%0s cycle %0d: interrupt unknown, irq_done %b irq_error %b", phase, cycle, irq_done,
                 irq_error);
        failures = failures + 1;
      end
    end
  endtask

  // every flop and macro starts unknown, and the bus is idle and known from the first edge
  initial begin
    failures = 0;
    rst_n = 1'b0;
    paddr = 12'h0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    pwdata = 32'h0;
    pstrb = 4'h0;
    pprot = 3'h0;
    m_axi_awready = 1'b0;
    m_axi_wready = 1'b0;
    m_axi_bid = 4'h0;
    m_axi_bresp = 2'h0;
    m_axi_bvalid = 1'b0;
    m_axi_arready = 1'b0;
    m_axi_rid = 4'h0;
    m_axi_rdata = 128'h0;
    m_axi_rresp = 2'h0;
    m_axi_rlast = 1'b0;
    m_axi_rvalid = 1'b0;

    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
    end
    check_known("in reset");

    rst_n = 1'b1;
    for (cycle = 0; cycle < IDLE_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      check_known("after reset");
    end

    // a read of ID shows that the APB side answers with known data
    @(negedge clk);
    paddr = 12'h000;
    psel = 1'b1;
    @(negedge clk);
    penable = 1'b1;
    #0.9;
    if (pready !== 1'b1 || pslverr !== 1'b0 || prdata !== ID_VALUE) begin
      $display("ID read: pready %b pslverr %b prdata %h", pready, pslverr, prdata);
      failures = failures + 1;
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;

    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d checks saw unknown outputs", failures);
    end
    $finish;
  end
