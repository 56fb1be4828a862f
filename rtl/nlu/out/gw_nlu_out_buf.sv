module gw_nlu_out_buf
  import gw_pkg::*;
  import gw_nlu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic wr_valid,
    input logic [OSLOT_W-1:0] wr_bank,
    input logic [OBUF_LAW-1:0] wr_addr,
    input logic [WORD_W-1:0] wr_data,

    gw_obuf_rd_if.post obuf
);

  logic ready_q;
  logic rd_take;
  logic [OSLOT_W-1:0] rd_bank;
  logic [OBUF_LAW-1:0] rd_addr;
  logic [OSLOTS-1:0][WORD_W-1:0] bank_rdata;
  logic rsp_pending;
  logic [OSLOT_W-1:0] rsp_bank;

  assign obuf.req_ready = ready_q;
  assign rd_take = obuf.req_valid && ready_q;
  assign rd_bank = obuf.req_addr[OBUF_AW-1:OBUF_LAW];
  assign rd_addr = obuf.req_addr[OBUF_LAW-1:0];

  // a write and a read never meet in one bank, so each bank takes whichever is present
  for (genvar b = 0; b < OSLOTS; b++) begin : g_bank
    logic bank_write;
    logic bank_read;

    assign bank_write = wr_valid && (wr_bank == OSLOT_W'(b));
    assign bank_read  = rd_take && (rd_bank == OSLOT_W'(b));

    gw_ram_sp #(
        .DEPTH(OSLOT_WORDS),
        .WIDTH(WORD_W)
    ) u_bank (
        .clk(clk),
        .en(bank_write || bank_read),
        .we(bank_write),
        .addr(bank_write ? wr_addr : rd_addr),
        .wdata(wr_data),
        .rdata(bank_rdata[b])
    );
  end

  // read responses two cycles after the request, left out of the flush because gw_dma waits
  // for a response to every request it made
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      rsp_pending <= 1'b0;
      rsp_bank <= '0;
      obuf.rsp_valid <= 1'b0;
    end else begin
      ready_q <= 1'b1;
      rsp_pending <= rd_take;
      rsp_bank <= rd_bank;
      obuf.rsp_valid <= rsp_pending;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_pending) begin
      obuf.rsp_data <= bank_rdata[rsp_bank];
    end
  end

endmodule
