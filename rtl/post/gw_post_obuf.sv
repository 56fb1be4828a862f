module gw_post_obuf
  import gw_pkg::*;
  import gw_post_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // beat tag one stage ahead of its outputs
    input logic beat_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the position fields of the tag matter here
    input beat_tag_t beat_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [LANES-1:0][ACT_W-1:0] y,

    gw_obuf_rd_if.post obuf,

    output logic pslot_released,
    output logic row_done
);

  localparam int BANK_W = OBUF_AW - OBUF_LAW;
  localparam int POOL_AW = BYTE_AW + 1;

  typedef logic [WORD_BYTES-1:0][ACT_W-1:0] word_t;

  // beat at the collect stage
  logic col_valid;
  logic col_pool;
  logic col_pair_odd;
  logic [BYTE_AW-1:0] col_byte;
  logic col_complete;
  logic col_merge;
  logic [OBUF_LAW-1:0] col_addr;
  logic col_pslot_end;
  logic col_row_end;

  logic word_last;
  logic [OBUF_LAW-1:0] word_offset;

  word_t [LANES-1:0] collect;
  logic [LANES-1:0][ACT_W-1:0] hold;

  // word write
  logic wr_valid;
  logic wr_merge;
  logic [OBUF_LAW-1:0] wr_addr;
  logic wr_pslot_end;
  logic wr_row_end;

  // ram port
  logic post_read;
  logic post_busy;
  logic dma_take;
  logic [BANK_W-1:0] dma_bank;
  logic [OBUF_LAW-1:0] bank_addr;
  logic [LANES-1:0][WORD_W-1:0] bank_rdata;
  word_t [LANES-1:0] bank_wdata;
  logic ready_q;
  logic rsp_pending;
  logic [BANK_W-1:0] rsp_bank;

  // word position of the beat
  always_comb begin
    if (beat_tag.pool) begin
      word_last = beat_tag.out_col[0] && (beat_tag.out_col[POOL_AW-1:1] == '1 || beat_tag.row_end);
      word_offset = OBUF_LAW'(beat_tag.out_col >> POOL_AW);
    end else begin
      word_last   = (beat_tag.out_col[BYTE_AW-1:0] == '1) || beat_tag.row_end;
      word_offset = OBUF_LAW'(beat_tag.out_col >> BYTE_AW);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      col_valid     <= 1'b0;
      col_pool      <= 1'b0;
      col_pair_odd  <= 1'b0;
      col_byte      <= '0;
      col_complete  <= 1'b0;
      col_merge     <= 1'b0;
      col_addr      <= '0;
      col_pslot_end <= 1'b0;
      col_row_end   <= 1'b0;
    end else begin
      col_valid <= beat_valid;
      col_pool <= beat_tag.pool;
      col_pair_odd <= beat_tag.out_col[0];
      col_byte <= beat_tag.pool ? beat_tag.out_col[POOL_AW-1:1] : beat_tag.out_col[BYTE_AW-1:0];
      col_complete <= beat_valid && word_last;
      col_merge <= beat_valid && word_last && beat_tag.pool && beat_tag.pool_row_odd;
      col_addr <= beat_tag.out_addr + word_offset;
      col_pslot_end <= beat_valid && beat_tag.pslot_end;
      col_row_end <= beat_valid && beat_tag.row_end && (!beat_tag.pool || beat_tag.pool_row_odd);
    end
  end

  // transposer, where with pooling the even column waits in the hold register and the pair
  // maximum enters the word
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic signed [ACT_W-1:0] pair_max;

    assign pair_max = ($signed(hold[l]) > $signed(y[l])) ? hold[l] : y[l];

    always_ff @(posedge clk) begin
      if (col_valid && col_pool && !col_pair_odd) begin
        hold[l] <= y[l];
      end
      if (col_valid && !col_pool) begin
        collect[l][col_byte] <= y[l];
      end else if (col_valid && col_pair_odd) begin
        collect[l][col_byte] <= pair_max;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_valid     <= 1'b0;
      wr_merge     <= 1'b0;
      wr_addr      <= '0;
      wr_pslot_end <= 1'b0;
      wr_row_end   <= 1'b0;
    end else begin
      wr_valid     <= col_complete;
      wr_merge     <= col_merge;
      wr_addr      <= col_addr;
      wr_pslot_end <= col_pslot_end;
      wr_row_end   <= col_row_end;
    end
  end

  // an odd pool row reads the even row's maxima in the cycle of a word's last column and writes
  // the merged word in the next one, and because the pair's even column came just before, no
  // other word write can fall into the read cycle
  for (genvar l = 0; l < LANES; l++) begin : g_merge
    for (genvar b = 0; b < WORD_BYTES; b++) begin : g_byte
      logic signed [ACT_W-1:0] stored;
      logic signed [ACT_W-1:0] fresh;

      assign stored = bank_rdata[l][b*ACT_W+:ACT_W];
      assign fresh = collect[l][b];
      assign bank_wdata[l][b] = (wr_merge && (stored > fresh)) ? stored : fresh;
    end
  end

  // port sharing
  assign post_read = col_merge;
  assign post_busy = post_read || wr_valid;
  assign obuf.req_ready = ready_q && !post_busy;
  assign dma_take = obuf.req_valid && obuf.req_ready;
  assign dma_bank = obuf.req_addr[OBUF_AW-1:OBUF_LAW];

  always_comb begin
    if (wr_valid) begin
      bank_addr = wr_addr;
    end else if (post_read) begin
      bank_addr = col_addr;
    end else begin
      bank_addr = obuf.req_addr[OBUF_LAW-1:0];
    end
  end

  for (genvar l = 0; l < OBUF_BANKS; l++) begin : g_bank
    gw_ram_sp #(
        .DEPTH(OBUF_BANK_WORDS),
        .WIDTH(WORD_W)
    ) u_bank (
        .clk  (clk),
        .en   (post_busy || (dma_take && (dma_bank == BANK_W'(l)))),
        .we   (wr_valid),
        .addr (bank_addr),
        .wdata(bank_wdata[l]),
        .rdata(bank_rdata[l])
    );
  end

  // read responses
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q        <= 1'b0;
      rsp_pending    <= 1'b0;
      rsp_bank       <= '0;
      obuf.rsp_valid <= 1'b0;
    end else begin
      ready_q        <= 1'b1;
      rsp_pending    <= dma_take;
      rsp_bank       <= dma_bank;
      obuf.rsp_valid <= rsp_pending;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_pending) begin
      obuf.rsp_data <= bank_rdata[rsp_bank];
    end
  end

  // done pulses follow the last word write of the beat or row
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pslot_released <= 1'b0;
      row_done       <= 1'b0;
    end else begin
      pslot_released <= wr_pslot_end;
      row_done       <= wr_row_end;
    end
  end

endmodule
