module gw_act_buf_store
  import gw_pkg::*;
  import gw_act_buf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic fill_write,
    input logic [ACT_AW-1:0] fill_addr,
    input logic [WORD_W-1:0] fill_data,

    input logic [READERS-1:0] req_valid,
    input logic [READERS-1:0][ACT_AW-1:0] req_addr,
    input logic [POS_W-1:0] req_pos,
    input logic [POS_W-1:0] ring_head,

    output logic [ACT_BANKS-1:0][WORD_W-1:0] bus,
    output logic [READERS-1:0] bus_valid,
    output logic [READERS-1:0][BANK_W-1:0] bus_bank,
    output logic [READERS-1:0][POS_W-1:0] bus_pos,

    output logic [ACT_BANKS-1:0] bank_read,
    output logic [ACT_BANKS-1:0] bank_write,
    output logic [  READERS-1:0] req_overflow
);

  localparam int ENTRY_W = $bits(bank_req_t);
  localparam int REQ_COUNT_W = $clog2(RING_WORDS + 1);

  // reader request queues
  logic [READERS-1:0] head_valid;
  bank_req_t [READERS-1:0] head;
  logic [READERS-1:0] pop;

  // arbitration
  logic [BANK_W-1:0] fill_bank;
  logic [ACT_BANKS-1:0] fill_hit;
  logic [READERS-1:0][POS_W-1:0] age;
  logic [ACT_BANKS-1:0][READERS-1:0] grant;
  logic [ACT_BANKS-1:0] grant_any;
  logic [ACT_BANKS-1:0][BANK_AW-1:0] grant_row;

  // bank ports
  logic [ACT_BANKS-1:0] port_read;
  logic [ACT_BANKS-1:0] port_write;
  logic [ACT_BANKS-1:0][BANK_AW-1:0] port_row;
  logic [WORD_W-1:0] port_wdata;
  logic [ACT_BANKS-1:0] data_read;
  logic [ACT_BANKS-1:0][WORD_W-1:0] rdata;

  // return pipeline per reader
  logic [READERS-1:0] ret_valid_1;
  logic [READERS-1:0][BANK_W-1:0] ret_bank_1;
  logic [READERS-1:0][POS_W-1:0] ret_pos_1;
  logic [READERS-1:0] ret_valid_2;
  logic [READERS-1:0][BANK_W-1:0] ret_bank_2;
  logic [READERS-1:0][POS_W-1:0] ret_pos_2;

  // lowest set bit, through a log-depth prefix OR
  function automatic logic [READERS-1:0] first_one(logic [READERS-1:0] request);
    logic [READERS-1:0] below;
    below = request << 1;
    for (int span = 1; span < READERS; span = span * 2) begin
      below = below | (below << span);
    end
    return request & ~below;
  endfunction

  for (genvar j = 0; j < READERS; j++) begin : g_queue
    /* verilator lint_off UNUSEDSIGNAL */  // bounds are checked on the fifo itself
    logic [REQ_COUNT_W-1:0] count;
    /* verilator lint_on UNUSEDSIGNAL */
    logic in_ready;
    bank_req_t in_data;

    assign in_data.bank = bank_of(req_addr[j]);
    assign in_data.row = row_of(req_addr[j]);
    assign in_data.pos = req_pos;
    assign req_overflow[j] = req_valid[j] && !in_ready;

    gw_fifo #(
        .WIDTH(ENTRY_W),
        .DEPTH(RING_WORDS)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (flush),
        .in_valid (req_valid[j]),
        .in_ready (in_ready),
        .in_data  (in_data),
        .out_valid(head_valid[j]),
        .out_ready(pop[j]),
        .out_data (head[j]),
        .count    (count)
    );

    // ring distance from the oldest open column
    always_comb begin
      age[j] = '0;
      for (int a = 0; a < RING_WORDS; a++) begin
        logic [POS_W-1:0] pos;
        pos = ring_head;
        for (int s = 0; s < a; s++) begin
          pos = pos_inc(pos);
        end
        if (head[j].pos == pos) begin
          age[j] = POS_W'(a);
        end
      end
    end
  end

  // fill writes take their bank outright, which the readers ride out on their margin of
  // several words because the fill writes at most one word a cycle
  assign fill_bank = bank_of(fill_addr);

  for (genvar b = 0; b < ACT_BANKS; b++) begin : g_arb
    logic [READERS-1:0] oldest;
    logic [READERS-1:0] candidates;

    assign fill_hit[b] = fill_write && (fill_bank == BANK_W'(b));

    always_comb begin
      oldest = '0;
      candidates = '0;
      for (int a = RING_WORDS - 1; a >= 0; a--) begin
        for (int j = 0; j < READERS; j++) begin
          candidates[j] = head_valid[j] && (head[j].bank == BANK_W'(b)) && (age[j] == POS_W'(a));
        end
        if (candidates != '0) begin
          oldest = candidates;
        end
      end
    end

    assign grant[b] = fill_hit[b] ? '0 : first_one(oldest);
    assign grant_any[b] = (grant[b] != '0);

    always_comb begin
      grant_row[b] = '0;
      for (int j = 0; j < READERS; j++) begin
        grant_row[b] |= grant[b][j] ? head[j].row : '0;
      end
    end
  end

  always_comb begin
    pop = '0;
    for (int b = 0; b < ACT_BANKS; b++) begin
      pop |= grant[b];
    end
  end

  // bank port registers, where a flush drops reads but never a fill write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      port_write <= '0;
    end else begin
      port_write <= fill_hit;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      port_read <= '0;
      data_read <= '0;
    end else begin
      port_read <= grant_any;
      data_read <= port_read;
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < ACT_BANKS; b++) begin
      port_row[b] <= fill_hit[b] ? row_of(fill_addr) : grant_row[b];
    end
    if (fill_write) begin
      port_wdata <= fill_data;
    end
  end

  for (genvar b = 0; b < ACT_BANKS; b++) begin : g_bank
    gw_ram_sp #(
        .DEPTH(BANK_WORDS),
        .WIDTH(WORD_W)
    ) u_ram (
        .clk  (clk),
        .en   (port_read[b] || port_write[b]),
        .we   (port_write[b]),
        .addr (port_row[b]),
        .wdata(port_wdata),
        .rdata(rdata[b])
    );
  end

  // read data is registered at the banks before it fans out to the readers
  always_ff @(posedge clk) begin
    for (int b = 0; b < ACT_BANKS; b++) begin
      if (data_read[b]) begin
        bus[b] <= rdata[b];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ret_valid_1 <= '0;
      ret_valid_2 <= '0;
      bus_valid   <= '0;
    end else begin
      ret_valid_1 <= pop;
      ret_valid_2 <= ret_valid_1;
      bus_valid   <= ret_valid_2;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_bank_1 <= '0;
      ret_pos_1  <= '0;
      ret_bank_2 <= '0;
      ret_pos_2  <= '0;
      bus_bank   <= '0;
      bus_pos    <= '0;
    end else begin
      for (int j = 0; j < READERS; j++) begin
        ret_bank_1[j] <= head[j].bank;
        ret_pos_1[j]  <= head[j].pos;
      end
      ret_bank_2 <= ret_bank_1;
      ret_pos_2  <= ret_pos_1;
      bus_bank   <= ret_bank_2;
      bus_pos    <= ret_pos_2;
    end
  end

  assign bank_read  = port_read;
  assign bank_write = port_write;

endmodule
