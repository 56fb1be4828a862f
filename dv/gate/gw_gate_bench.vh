  localparam integer RESET_CYCLES = 16;
  localparam integer WINDOW_BYTES = 65536;
  localparam integer MAX_LAYERS = 8;
  localparam integer DESC_WORDS = 12;
  localparam integer LAYER_WORDS = DESC_WORDS + 3;
  localparam integer CASE_WORDS = 3 + MAX_LAYERS * LAYER_WORDS;
  localparam integer QUEUE_DEPTH = 32;
  localparam integer BEAT_BYTES = 16;
  localparam integer APB_WAITS_MAX = 64;
  localparam integer POLL_CYCLES = 32;
  localparam integer REPORT_LIMIT = 20;
  localparam integer PROGRESS_CYCLES = 100;

  localparam [2:0] SIZE_BEAT = 3'd4;
  localparam [1:0] BURST_INCR = 2'd1;

  // case.hex words of a layer after its descriptor
  localparam integer TAG_WORD = DESC_WORDS;
  localparam integer CAUSE_WORD = DESC_WORDS + 1;
  localparam integer SATURATED_WORD = DESC_WORDS + 2;

  // registers at the same address in both blocks
  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_STATUS = 12'h008;
  localparam [11:0] REG_IRQ_STATUS = 12'h00c;
  localparam [11:0] REG_IRQ_ENABLE = 12'h010;
  localparam [11:0] REG_ERR_STATUS = 12'h014;
  localparam [11:0] REG_STAGING = 12'h040;
  localparam [11:0] REG_PUSH = 12'h070;
  localparam [11:0] REG_REC_INFO = 12'h080;
  localparam [11:0] REG_REC_SATURATED = 12'h084;

  reg clk;

  // bench side, changed only on the rising edge
  reg rst_n_q;
  reg [11:0] paddr_q;
  reg psel_q;
  reg penable_q;
  reg pwrite_q;
  reg [31:0] pwdata_q;
  reg [3:0] pstrb_q;
  reg awready_q;
  reg wready_q;
  reg [3:0] bid_q;
  reg bvalid_q;
  reg arready_q;
  reg [3:0] rid_q;
  reg [127:0] rdata_q;
  reg rlast_q;
  reg rvalid_q;

  // design inputs
  wire rst_n;
  wire [11:0] paddr;
  wire psel;
  wire penable;
  wire pwrite;
  wire [31:0] pwdata;
  wire [3:0] pstrb;
  wire m_axi_awready;
  wire m_axi_wready;
  wire [3:0] m_axi_bid;
  wire m_axi_bvalid;
  wire m_axi_arready;
  wire [3:0] m_axi_rid;
  wire [127:0] m_axi_rdata;
  wire m_axi_rlast;
  wire m_axi_rvalid;
  wire [2:0] pprot;
  wire [1:0] m_axi_bresp;
  wire [1:0] m_axi_rresp;

  // design outputs
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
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

  // outputs as the next rising edge sees them
  reg [31:0] s_prdata;
  reg s_pready;
  reg s_pslverr;
  reg [3:0] s_awid;
  reg [31:0] s_awaddr;
  reg [7:0] s_awlen;
  reg [2:0] s_awsize;
  reg [1:0] s_awburst;
  reg s_awvalid;
  reg [127:0] s_wdata;
  reg [15:0] s_wstrb;
  reg s_wlast;
  reg s_wvalid;
  reg s_bready;
  reg [3:0] s_arid;
  reg [31:0] s_araddr;
  reg [7:0] s_arlen;
  reg [2:0] s_arsize;
  reg [1:0] s_arburst;
  reg s_arvalid;
  reg s_rready;
  reg s_irq_done;
  reg s_irq_error;

  // case data and memory
  reg [31:0] case_words[0:CASE_WORDS-1];
  reg [7:0] memory[0:WINDOW_BYTES-1];
  reg [8:0] expected[0:WINDOW_BYTES-1];
  reg written[0:WINDOW_BYTES-1];
  reg rewritten[0:WINDOW_BYTES-1];
  reg [31:0] window_base;
  reg [31:0] timeout;
  integer layers;

  // axi queues
  reg [31:0] ar_addr[0:QUEUE_DEPTH-1];
  reg [7:0] ar_len[0:QUEUE_DEPTH-1];
  reg [3:0] ar_id[0:QUEUE_DEPTH-1];
  integer ar_head;
  integer ar_count;
  integer r_beat;
  reg [31:0] aw_addr[0:QUEUE_DEPTH-1];
  reg [7:0] aw_len[0:QUEUE_DEPTH-1];
  reg [3:0] aw_id[0:QUEUE_DEPTH-1];
  integer aw_head;
  integer aw_count;
  integer w_beat;
  reg [3:0] b_id[0:QUEUE_DEPTH-1];
  integer b_head;
  integer b_count;

  integer failures;
  integer cycle;
  integer read_bursts;
  integer read_beats;
  integer write_bursts;
  integer write_beats;
  integer responses;
  reg out_of_reset;
  reg [8*512-1:0] case_dir;

  // inputs change 0.1 ns after the edge to keep the zero-delay cells from racing the bench
  assign #0.1 rst_n = rst_n_q;
  assign #0.1 paddr = paddr_q;
  assign #0.1 psel = psel_q;
  assign #0.1 penable = penable_q;
  assign #0.1 pwrite = pwrite_q;
  assign #0.1 pwdata = pwdata_q;
  assign #0.1 pstrb = pstrb_q;
  assign #0.1 m_axi_awready = awready_q;
  assign #0.1 m_axi_wready = wready_q;
  assign #0.1 m_axi_bid = bid_q;
  assign #0.1 m_axi_bvalid = bvalid_q;
  assign #0.1 m_axi_arready = arready_q;
  assign #0.1 m_axi_rid = rid_q;
  assign #0.1 m_axi_rdata = rdata_q;
  assign #0.1 m_axi_rlast = rlast_q;
  assign #0.1 m_axi_rvalid = rvalid_q;
  assign pprot = 3'b000;
  assign m_axi_bresp = 2'b00;
  assign m_axi_rresp = 2'b00;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // sample between the edges
  always @(negedge clk) begin
    s_prdata <= prdata;
    s_pready <= pready;
    s_pslverr <= pslverr;
    s_awid <= m_axi_awid;
    s_awaddr <= m_axi_awaddr;
    s_awlen <= m_axi_awlen;
    s_awsize <= m_axi_awsize;
    s_awburst <= m_axi_awburst;
    s_awvalid <= m_axi_awvalid;
    s_wdata <= m_axi_wdata;
    s_wstrb <= m_axi_wstrb;
    s_wlast <= m_axi_wlast;
    s_wvalid <= m_axi_wvalid;
    s_bready <= m_axi_bready;
    s_arid <= m_axi_arid;
    s_araddr <= m_axi_araddr;
    s_arlen <= m_axi_arlen;
    s_arsize <= m_axi_arsize;
    s_arburst <= m_axi_arburst;
    s_arvalid <= m_axi_arvalid;
    s_rready <= m_axi_rready;
    s_irq_done <= irq_done;
    s_irq_error <= irq_error;

    if (out_of_reset && ^{pready, pslverr, m_axi_awvalid, m_axi_wvalid, m_axi_arvalid,
                          m_axi_bready, m_axi_rready, irq_done, irq_error} === 1'bx) begin
      fail_note($sformatf("cycle %0d: unknown control output, pready %b pslverr %b awvalid %b wvalid %b arvalid %b bready %b rready %b irq %b%b",
                          cycle, pready, pslverr, m_axi_awvalid, m_axi_wvalid, m_axi_arvalid,
                          m_axi_bready, m_axi_rready, irq_done, irq_error));
    end
  end

  task fail_note;
    input string message;
    begin
      failures = failures + 1;
      $display("ERROR %0s", message);

      // a gate-level run that has gone wrong is slow to reach the watchdog, so it stops here
      if (failures >= REPORT_LIMIT) begin
        $display("TEST FAILED: stopped after %0d errors", failures);
        $finish;
      end
    end
  endtask

  function in_window;
    input [31:0] address;
    begin
      in_window = address - window_base < WINDOW_BYTES;
    end
  endfunction

  // watchdog and progress
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle % PROGRESS_CYCLES == 0) begin
      $display("cycle %0d", cycle);
      $fflush;
    end
    if (cycle > timeout) begin
      $display("TEST FAILED: no completion within %0d cycles", timeout);
      $finish;
    end
  end

  // memory behind the axi port
  integer byte_index;
  reg [31:0] beat_address;
  reg [31:0] offset;

  always @(posedge clk) begin
    if (!rst_n_q) begin
      ar_head = 0;
      ar_count = 0;
      r_beat = 0;
      aw_head = 0;
      aw_count = 0;
      w_beat = 0;
      b_head = 0;
      b_count = 0;
    end else begin

      // read address
      if (s_arvalid === 1'b1 && arready_q) begin
        if (s_arsize !== SIZE_BEAT || s_arburst !== BURST_INCR) begin
          fail_note($sformatf("read burst at %h has size %0d burst %0d", s_araddr, s_arsize,
                              s_arburst));
        end
        ar_addr[(ar_head+ar_count)%QUEUE_DEPTH] = s_araddr;
        ar_len[(ar_head+ar_count)%QUEUE_DEPTH] = s_arlen;
        ar_id[(ar_head+ar_count)%QUEUE_DEPTH] = s_arid;
        ar_count = ar_count + 1;
        read_bursts = read_bursts + 1;
      end

      // read data
      if (rvalid_q && s_rready === 1'b1) begin
        read_beats = read_beats + 1;
        if (rlast_q) begin
          ar_head = (ar_head + 1) % QUEUE_DEPTH;
          ar_count = ar_count - 1;
          r_beat = 0;
        end else begin
          r_beat = r_beat + 1;
        end
      end

      // write address
      if (s_awvalid === 1'b1 && awready_q) begin
        if (s_awsize !== SIZE_BEAT || s_awburst !== BURST_INCR) begin
          fail_note($sformatf("write burst at %h has size %0d burst %0d", s_awaddr, s_awsize,
                              s_awburst));
        end
        aw_addr[(aw_head+aw_count)%QUEUE_DEPTH] = s_awaddr;
        aw_len[(aw_head+aw_count)%QUEUE_DEPTH] = s_awlen;
        aw_id[(aw_head+aw_count)%QUEUE_DEPTH] = s_awid;
        aw_count = aw_count + 1;
        write_bursts = write_bursts + 1;
      end

      // write data
      if (s_wvalid === 1'b1 && wready_q) begin
        beat_address = {aw_addr[aw_head][31:4], 4'h0} + w_beat * BEAT_BYTES;
        for (byte_index = 0; byte_index < BEAT_BYTES; byte_index = byte_index + 1) begin
          if (s_wstrb[byte_index] !== 1'b0) begin
            offset = beat_address + byte_index - window_base;
            if (s_wstrb[byte_index] !== 1'b1 || ^s_wdata[8*byte_index+:8] === 1'bx) begin
              fail_note($sformatf("write of %h has an unknown strobe or byte",
                                  beat_address + byte_index));
            end else if (!in_window(beat_address + byte_index)) begin
              fail_note($sformatf("write of %h outside the memory", beat_address + byte_index));
            end else if (expected[offset][8] !== 1'b1) begin
              fail_note($sformatf("write of %h, which no layer writes", beat_address + byte_index));
            end else begin
              memory[offset] = s_wdata[8*byte_index+:8];
              rewritten[offset] = written[offset];
              written[offset] = 1'b1;
            end
          end
        end
        write_beats = write_beats + 1;
        if ((s_wlast === 1'b1) != (w_beat == aw_len[aw_head])) begin
          fail_note($sformatf("wlast %b on beat %0d of a burst of %0d", s_wlast, w_beat,
                              aw_len[aw_head] + 1));
        end
        if (w_beat == aw_len[aw_head]) begin
          b_id[(b_head+b_count)%QUEUE_DEPTH] = aw_id[aw_head];
          b_count = b_count + 1;
          aw_head = (aw_head + 1) % QUEUE_DEPTH;
          aw_count = aw_count - 1;
          w_beat = 0;
        end else begin
          w_beat = w_beat + 1;
        end
      end

      // write response
      if (bvalid_q && s_bready === 1'b1) begin
        b_head = (b_head + 1) % QUEUE_DEPTH;
        b_count = b_count - 1;
        responses = responses + 1;
      end
    end

    // drive the next cycle
    arready_q <= rst_n_q && ar_count < QUEUE_DEPTH - 1;
    awready_q <= rst_n_q && aw_count < QUEUE_DEPTH - 1;
    wready_q <= rst_n_q && aw_count != 0;
    bvalid_q <= rst_n_q && b_count != 0;
    bid_q <= b_id[b_head];
    rvalid_q <= rst_n_q && ar_count != 0;
    rid_q <= ar_id[ar_head];
    rlast_q <= r_beat == ar_len[ar_head];
    beat_address = {ar_addr[ar_head][31:4], 4'h0} + r_beat * BEAT_BYTES;
    for (byte_index = 0; byte_index < BEAT_BYTES; byte_index = byte_index + 1) begin
      rdata_q[8*byte_index+:8] <= memory[(beat_address+byte_index-window_base)%WINDOW_BYTES];
    end
    if (rst_n_q && ar_count != 0 && !in_window(beat_address)) begin
      fail_note($sformatf("read of %h outside the memory", beat_address));
    end
  end

  // apb
  task apb_access;
    input write;
    input [11:0] address;
    input [31:0] data;
    output [31:0] read_data;
    output error;
    integer waits;
    begin
      @(posedge clk);
      psel_q <= 1'b1;
      penable_q <= 1'b0;
      pwrite_q <= write;
      paddr_q <= address;
      pwdata_q <= data;
      pstrb_q <= write ? 4'hf : 4'h0;
      @(posedge clk);
      penable_q <= 1'b1;
      waits = 0;
      @(posedge clk);
      while (s_pready !== 1'b1 && waits < APB_WAITS_MAX) begin
        waits = waits + 1;
        @(posedge clk);
      end
      if (s_pready !== 1'b1) begin
        fail_note($sformatf("APB access to %h got no pready", address));
      end
      read_data = s_prdata;
      error = s_pslverr;
      psel_q <= 1'b0;
      penable_q <= 1'b0;
    end
  endtask

  task apb_write;
    input [11:0] address;
    input [31:0] data;
    reg [31:0] ignored;
    reg error;
    begin
      apb_access(1'b1, address, data, ignored, error);
      if (error !== 1'b0) begin
        fail_note($sformatf("APB write to %h answered pslverr %b", address, error));
      end
    end
  endtask

  task apb_read;
    input [11:0] address;
    output [31:0] data;
    reg error;
    begin
      apb_access(1'b0, address, 32'h0, data, error);
      if (error !== 1'b0 || ^data === 1'bx) begin
        fail_note($sformatf("APB read of %h gave %h with pslverr %b", address, data, error));
      end
    end
  endtask

  task expect_read;
    input [11:0] address;
    input [31:0] value;
    input [31:0] mask;
    reg [31:0] data;
    begin
      apb_read(address, data);
      if ((data & mask) !== (value & mask)) begin
        fail_note($sformatf("register %h reads %h, expected %h under mask %h", address, data,
                            value, mask));
      end
    end
  endtask

  // bench state, case files and the idle bus
  task start_bench;
    integer index;
    begin
      failures = 0;
      cycle = 0;
      read_bursts = 0;
      read_beats = 0;
      write_bursts = 0;
      write_beats = 0;
      responses = 0;
      out_of_reset = 1'b0;
      rst_n_q = 1'b0;
      psel_q = 1'b0;
      penable_q = 1'b0;
      pwrite_q = 1'b0;
      paddr_q = 12'h0;
      pwdata_q = 32'h0;
      pstrb_q = 4'h0;
      arready_q = 1'b0;
      awready_q = 1'b0;
      wready_q = 1'b0;
      bvalid_q = 1'b0;
      rvalid_q = 1'b0;
      timeout = 32'hffff_ffff;

      if (!$value$plusargs("case=%s", case_dir)) begin
        $display("TEST FAILED: no +case=DIR given");
        $finish;
      end
      for (index = 0; index < WINDOW_BYTES; index = index + 1) begin
        written[index] = 1'b0;
        rewritten[index] = 1'b0;
      end
      $readmemh($sformatf("%0s/case.hex", case_dir), case_words);
      $readmemh($sformatf("%0s/mem.hex", case_dir), memory);
      $readmemh($sformatf("%0s/expect.hex", case_dir), expected);
      window_base = case_words[0];
      layers = case_words[2];
      if (^case_words[1] === 1'bx || layers < 1 || layers > MAX_LAYERS) begin
        $display("TEST FAILED: case.hex holds no usable case");
        $finish;
      end
    end
  endtask

  function [31:0] layer_word;
    input integer layer;
    input integer index;
    begin
      layer_word = case_words[3+layer*LAYER_WORDS+index];
    end
  endfunction

  // reset, then the ID register
  task release_reset;
    begin
      repeat (RESET_CYCLES) @(posedge clk);
      timeout = case_words[1] + RESET_CYCLES;
      rst_n_q <= 1'b1;
      @(posedge clk);
      out_of_reset = 1'b1;
      expect_read(REG_ID, ID_VALUE, 32'hffff_ffff);
    end
  endtask

  task push_layers;
    integer layer;
    integer index;
    begin
      for (layer = 0; layer < layers; layer = layer + 1) begin
        for (index = 0; index < DESC_WORDS; index = index + 1) begin
          apb_write(REG_STAGING + 4 * index, layer_word(layer, index));
        end
        apb_write(REG_PUSH, 32'h0);
      end
    end
  endtask

  // poll until no descriptor is pending
  task wait_for_records;
    reg [31:0] status;
    begin
      status = 32'h1;
      while (status[0] !== 1'b0) begin
        repeat (POLL_CYCLES) @(posedge clk);
        apb_read(REG_STATUS, status);
      end
      if (s_irq_done !== 1'b1 || s_irq_error !== 1'b0) begin
        fail_note($sformatf("irq_done %b irq_error %b after the last record", s_irq_done,
                            s_irq_error));
      end
    end
  endtask

  // tag, cause and saturation count of the oldest record
  task check_record;
    input integer layer;
    output [31:0] info;
    reg [31:0] tag;
    reg [31:0] cause;
    begin
      tag = layer_word(layer, TAG_WORD);
      cause = layer_word(layer, CAUSE_WORD);
      apb_read(REG_REC_INFO, info);
      if (info[31] !== 1'b1 || info[15:0] !== tag[15:0] || info[19:16] !== cause[3:0]) begin
        fail_note($sformatf("record %0d reads %h, expected tag %h cause %0d", layer, info, tag,
                            cause));
      end
      expect_read(REG_REC_SATURATED, layer_word(layer, SATURATED_WORD), 32'hffff_ffff);
    end
  endtask

  task clear_interrupts;
    begin
      apb_write(REG_IRQ_STATUS, 32'h3);
      expect_read(REG_IRQ_STATUS, 32'h0, 32'h3);
      repeat (4) @(posedge clk);
      if (s_irq_done !== 1'b0) begin
        fail_note("irq_done still high after IRQ_STATUS was cleared");
      end
    end
  endtask

  // every expected byte written with its value, and every burst closed
  task compare_memory;
    integer index;
    integer mismatches;
    integer expected_bytes;
    begin
      mismatches = 0;
      expected_bytes = 0;
      for (index = 0; index < WINDOW_BYTES; index = index + 1) begin
        if (expected[index][8] === 1'b1) begin
          expected_bytes = expected_bytes + 1;
          if (!written[index] || memory[index] !== expected[index][7:0]) begin
            mismatches = mismatches + 1;
            if (mismatches <= REPORT_LIMIT) begin
              $display("ERROR byte %h: %0s %h, expected %h", window_base + index,
                       written[index] ? "wrote" : "never written, holds", memory[index],
                       expected[index][7:0]);
            end
          end
        end
      end
      failures = failures + mismatches;
      if (ar_count != 0 || aw_count != 0 || b_count != 0) begin
        fail_note($sformatf("bursts left open: %0d read, %0d write, %0d responses", ar_count,
                            aw_count, b_count));
      end
      $display("%0d cycles, %0d read bursts (%0d beats), %0d write bursts (%0d beats), %0d bytes checked",
               cycle, read_bursts, read_beats, write_bursts, write_beats, expected_bytes);
    end
  endtask

  task finish_test;
    begin
      if (failures == 0) begin
        $display("TEST PASSED");
      end else begin
        $display("TEST FAILED: %0d errors", failures);
      end
      $finish;
    end
  endtask
