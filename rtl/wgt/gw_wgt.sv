module gw_wgt
  import gw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    gw_fill_if.sink fill,
    gw_mult_if.monitor mult,
    gw_wset_if.wgt wset,
    gw_wgt_ctl_if.wgt ctl
);

  localparam int SETS = WGT_SETS;
  localparam int CODES_PER_WORD = WORD_W / CODE_W;
  localparam int WORD_COUNT_W = $clog2(WGT_BLOCK_WORDS + 1);
  localparam int WORD_INDEX_W = $clog2(WGT_BLOCK_WORDS);

  // below 16 lanes a depthwise block ends inside a word whose rest is not fetched, so those
  // codes are undefined and are neither checked nor loaded
  localparam int DW_TAIL_CODES = (LANES * TAPS) % CODES_PER_WORD;
  localparam logic [CODES_PER_WORD-1:0] DW_TAIL_SKIP =
      (DW_TAIL_CODES == 0) ? '0 : ~CODES_PER_WORD'((1 << DW_TAIL_CODES) - 1);

  // enough entries for a ring full of depthwise blocks, so the FIFO never holds back the fill
  localparam int BLOCK_SLOTS = WGT_WORDS / WGT_DW_BLOCK_WORDS;
  localparam int BLOCK_COUNT_W = $clog2(BLOCK_SLOTS + 1);

  typedef struct packed {
    logic [WGT_AW-1:0] start;
    logic dw;
    logic [LAYER_W-1:0] layer;
    logic bad;
  } block_t;

  // fill side
  logic fill_accept;
  logic fill_turn;
  logic [WGT_AW-1:0] fill_addr;
  logic [CODES_PER_WORD-1:0] code_ok;
  logic dw_tail;
  logic word_bad;
  logic [WORD_COUNT_W-1:0] fill_words;
  logic [WGT_AW-1:0] fill_start;
  logic fill_bad;

  // block FIFO
  block_t block_in;
  block_t block_out;
  logic block_push;
  logic block_in_ready;
  logic block_out_valid;
  logic block_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker only
  logic [BLOCK_COUNT_W-1:0] block_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // copy engine
  logic first_beat;
  logic [1:0] pending;
  logic two_copied;
  logic next_set;
  logic copy_start;
  logic copy_active;
  logic copy_read;
  logic copy_last;
  logic [WGT_AW-1:0] copy_addr;
  logic [WORD_INDEX_W-1:0] copy_word;
  logic [WORD_INDEX_W-1:0] copy_last_word;
  logic copy_set;
  logic copy_dw;
  logic [LAYER_W-1:0] copy_layer;
  logic copy_bad;

  // ring read stage
  logic [WORD_W-1:0] ram_rdata;
  logic read_valid;
  logic [WORD_INDEX_W-1:0] read_word;
  logic read_set;
  logic read_dw;
  logic read_last;
  logic [LAYER_W-1:0] read_layer;
  logic read_bad;
  logic [WGT_BLOCK_WORDS-1:0] read_word_hot;

  // set load stage
  logic load_valid;
  logic [CODES_PER_WORD-1:0][CODE_W-1:0] load_data;
  logic [WGT_BLOCK_WORDS-1:0] load_word;
  logic load_set;
  logic load_dw;
  logic load_last;
  logic [LAYER_W-1:0] load_layer;
  logic load_bad;
  logic [SETS-1:0] load_full;
  logic [SETS-1:0] load_depthwise;

  /* verilator lint_off UNUSEDSIGNAL */
  // line ends and errors are for gw_seq, and fill addresses wrap at the ring size
  logic unused_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  if (STORE_AW > WGT_AW) begin : g_addr_high
    assign unused_fill = ^{fill.line_end, fill.err, fill.addr[STORE_AW-1:WGT_AW]};
  end else begin : g_addr_full
    assign unused_fill = ^{fill.line_end, fill.err};
  end

  // code check on the write path
  for (genvar c = 0; c < CODES_PER_WORD; c++) begin : g_check
    assign code_ok[c] = code_legal(fill.data[c*CODE_W+:CODE_W]);
  end

  assign dw_tail = fill.req_end && (fill_words == WORD_COUNT_W'(WGT_DW_BLOCK_WORDS - 1));
  assign word_bad = !(&(code_ok | (dw_tail ? DW_TAIL_SKIP : '0)));

  // ring port, a waiting fill word goes ahead of the next copy read
  assign fill.ready = block_in_ready && (!copy_active || fill_turn);
  assign fill_accept = fill.valid && fill.ready;
  assign fill_addr = fill.addr[WGT_AW-1:0];
  assign copy_read = copy_active && !fill_accept;

  gw_ram_sp #(
      .DEPTH(WGT_WORDS),
      .WIDTH(WORD_W)
  ) u_ring (
      .clk(clk),
      .en(fill_accept || copy_read),
      .we(fill_accept),
      .addr(fill_accept ? fill_addr : copy_addr),
      .wdata(fill.data),
      .rdata(ram_rdata)
  );

  // block bookkeeping
  assign block_push = fill_accept && fill.req_end;
  assign block_in.start = (fill_words == '0) ? fill_addr : fill_start;
  assign block_in.dw = (fill_words == WORD_COUNT_W'(WGT_DW_BLOCK_WORDS - 1));
  assign block_in.layer = fill.layer;
  assign block_in.bad = fill_bad || word_bad;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.flush) begin
      fill_turn  <= 1'b0;
      fill_words <= '0;
      fill_start <= '0;
      fill_bad   <= 1'b0;
    end else begin
      fill_turn <= copy_active && fill.valid && !fill.ready;
      if (fill_accept) begin
        if (fill.req_end) begin
          fill_words <= '0;
          fill_bad   <= 1'b0;
        end else begin
          fill_words <= fill_words + 1'b1;
          fill_bad   <= fill_bad || word_bad;
          if (fill_words == '0) begin
            fill_start <= fill_addr;
          end
        end
      end
    end
  end

  gw_fifo #(
      .WIDTH($bits(block_t)),
      .DEPTH(BLOCK_SLOTS)
  ) u_blocks (
      .clk(clk),
      .rst_n(rst_n),
      .flush(ctl.flush),
      .in_valid(block_push),
      .in_ready(block_in_ready),
      .in_data(block_in),
      .out_valid(block_out_valid),
      .out_ready(block_pop),
      .out_data(block_out),
      .count(block_count)
  );

  // block j >= 2 waits for the first beat of block j-1, which frees set j mod 2
  assign first_beat = mult.valid && mult.tag.chunk_first;
  assign copy_start = !copy_active && block_out_valid && (!two_copied || pending == '0);
  assign block_pop  = copy_start;
  assign copy_last  = copy_read && (copy_word == copy_last_word);

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.flush) begin
      pending <= '0;
      two_copied <= 1'b0;
      next_set <= 1'b0;
      copy_active <= 1'b0;
      copy_addr <= '0;
      copy_word <= '0;
      copy_last_word <= '0;
      copy_set <= 1'b0;
      copy_dw <= 1'b0;
      copy_layer <= '0;
      copy_bad <= 1'b0;
    end else begin
      pending <= pending + {1'b0, copy_start} - {1'b0, first_beat};

      if (copy_start) begin
        copy_active <= 1'b1;
        copy_addr <= block_out.start;
        copy_word <= '0;
        copy_last_word <= block_out.dw ? WORD_INDEX_W'(WGT_DW_BLOCK_WORDS - 1) :
            WORD_INDEX_W'(WGT_BLOCK_WORDS - 1);
        copy_set <= next_set;
        copy_dw <= block_out.dw;
        copy_layer <= block_out.layer;
        copy_bad <= block_out.bad;
        next_set <= !next_set;
        if (next_set) begin
          two_copied <= 1'b1;
        end
      end else if (copy_read) begin
        copy_addr <= (copy_addr == WGT_AW'(WGT_WORDS - 1)) ? '0 : copy_addr + 1'b1;
        copy_word <= copy_word + 1'b1;
        if (copy_last) begin
          copy_active <= 1'b0;
        end
      end
    end
  end

  // ring read
  always_ff @(posedge clk) begin
    if (!rst_n || ctl.flush) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= copy_read;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_word <= '0;
      read_set  <= 1'b0;
      read_dw   <= 1'b0;
      read_last <= 1'b0;
    end else if (copy_read) begin
      read_word <= copy_word;
      read_set  <= copy_set;
      read_dw   <= copy_dw;
      read_last <= copy_last;
    end
  end

  always_ff @(posedge clk) begin
    if (copy_read) begin
      read_layer <= copy_layer;
      read_bad   <= copy_bad;
    end
  end

  for (genvar w = 0; w < WGT_BLOCK_WORDS; w++) begin : g_word
    assign read_word_hot[w] = (read_word == WORD_INDEX_W'(w));
  end

  // the ring output is registered before it fans out to both sets
  always_ff @(posedge clk) begin
    if (!rst_n || ctl.flush) begin
      load_valid <= 1'b0;
    end else begin
      load_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_word <= '0;
      load_set  <= 1'b0;
      load_dw   <= 1'b0;
      load_last <= 1'b0;
    end else if (read_valid) begin
      load_word <= read_word_hot;
      load_set  <= read_set;
      load_dw   <= read_dw;
      load_last <= read_last;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      load_data  <= ram_rdata;
      load_layer <= read_layer;
      load_bad   <= read_bad;
    end
  end

  for (genvar s = 0; s < SETS; s++) begin : g_set
    assign load_full[s] = load_valid && (load_set == 1'(s)) && !load_dw;
    assign load_depthwise[s] = load_valid && (load_set == 1'(s)) && load_dw;
  end

  // stationary sets
  for (genvar s = 0; s < SETS; s++) begin : g_code_set
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      for (genvar j = 0; j < TERMS; j++) begin : g_term
        localparam int FULL_INDEX = l * TERMS + j;
        localparam int FULL_WORD = FULL_INDEX / CODES_PER_WORD;
        localparam int FULL_CODE = FULL_INDEX % CODES_PER_WORD;

        logic write_full;
        logic write_depthwise;
        logic [CODE_W-1:0] depthwise_code;
        logic [CODE_W-1:0] code;

        assign write_full = load_full[s] && load_word[FULL_WORD];

        // a depthwise block fills slot 0 and clears the other slots with its first word
        if (j < TAPS) begin : g_slot0
          localparam int DW_INDEX = l * TAPS + j;
          localparam int DW_WORD = DW_INDEX / CODES_PER_WORD;
          localparam int DW_CODE = DW_INDEX % CODES_PER_WORD;

          assign write_depthwise = load_depthwise[s] && load_word[DW_WORD];
          assign depthwise_code  = load_data[DW_CODE];
        end else begin : g_slot
          assign write_depthwise = load_depthwise[s] && load_word[0];
          assign depthwise_code  = '0;
        end

        always_ff @(posedge clk) begin
          if (write_full) begin
            code <= load_data[FULL_CODE];
          end else if (write_depthwise) begin
            code <= depthwise_code;
          end
        end

        assign wset.code[s][l][j] = code;
      end
    end
  end

  // block loaded once its last word is in the set
  always_ff @(posedge clk) begin
    if (!rst_n || ctl.flush) begin
      ctl.block_loaded <= 1'b0;
      ctl.block_bad <= 1'b0;
      ctl.block_layer <= '0;
    end else begin
      ctl.block_loaded <= load_valid && load_last;
      if (load_valid && load_last) begin
        ctl.block_bad   <= load_bad;
        ctl.block_layer <= load_layer;
      end
    end
  end

endmodule
