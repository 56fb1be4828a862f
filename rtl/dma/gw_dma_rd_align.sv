module gw_dma_rd_align
  import gw_pkg::*;
  import gw_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [QUEUE_DEPTH-1:0] squash,

    input logic word_valid,
    output logic word_ready,
    input rd_word_t word,

    input logic token_valid,
    output logic token_ready,
    input rd_token_t token,

    input logic [CLIENT_PARAM:0] out_ready,
    output logic [CLIENT_PARAM:0] out_valid,
    output fill_word_t out_word,

    output logic busy
);

  logic [RD_WINDOW_BEATS-1:0][AXI_DATA_W-1:0] window;
  logic [RD_WINDOW_BEATS-1:0] window_err;
  logic [1:0] taken;
  logic req_done;
  logic truncated;

  logic [RD_WINDOW_BEATS-1:0][AXI_DATA_W-1:0] window_next;
  logic [RD_WINDOW_BEATS-1:0] err_next;
  logic [RD_WINDOW_BYTES-1:0][7:0] window_bytes;
  logic need;
  logic final_token;
  logic squashed;
  logic deliver;
  logic sink_ready;
  logic output_ok;
  logic take;
  logic shift;
  logic complete;
  logic emit;
  logic word_err;

  // tokens still owed to the current command
  assign need = !req_done && (word.drain || (taken != word.advance));
  assign final_token = token.req_last || !word.drain && (taken + 1'b1 == word.advance);

  // a word is delivered unless it is dropped for a squash
  assign squashed = squash[word.layer];
  assign deliver = !word.drain && !squashed && !truncated && !(take && token.marker);
  assign sink_ready = out_ready[word.client];
  assign output_ok = word.drain || squashed || truncated || sink_ready;

  assign take = word_valid && need && token_valid && (!final_token || output_ok);
  assign shift = take && !token.marker;
  assign complete = word_valid && output_ok && (!need || take && final_token);
  assign emit = complete && deliver;

  assign word_ready = complete;
  assign token_ready = take;

  // window after this cycle's beat, oldest beat first
  always_comb begin
    if (shift) begin
      window_next = {token.data, window[RD_WINDOW_BEATS-1:1]};
      err_next = {token.err, window_err[RD_WINDOW_BEATS-1:1]};
    end else begin
      window_next = window;
      err_next = window_err;
    end
  end

  assign window_bytes = window_next;

  // store word from the window, row byte 0 at byte 0
  always_comb begin
    out_word = '0;
    for (int b = 0; b < WORD_BYTES; b++) begin
      if (32'(word.pos) + b < RD_WINDOW_BYTES) begin
        out_word.data[8*b+:8] = window_bytes[32'(word.pos)+b];
      end
    end
    out_word.addr = word.addr;
    out_word.line_end = word.line_end;
    out_word.req_end = word.req_end;
    out_word.layer = word.layer;
    out_word.err = word_err;
  end

  always_comb begin
    word_err = 1'b0;
    for (int k = 0; k < RD_WINDOW_BEATS; k++) begin
      if (k >= RD_WINDOW_BEATS - 1 - 32'(word.span)) begin
        word_err |= err_next[k];
      end
    end
  end

  always_comb begin
    out_valid = '0;
    out_valid[word.client] = emit;
  end

  // beat data needs no reset
  always_ff @(posedge clk) begin
    if (shift) begin
      window <= window_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_err <= '0;
      taken <= '0;
      req_done <= 1'b0;
      truncated <= 1'b0;
    end else begin
      if (shift) begin
        window_err <= err_next;
      end

      if (complete) begin
        taken <= '0;
      end else if (take) begin
        taken <= taken + 1'b1;
      end

      if (complete && word.req_end) begin
        req_done  <= 1'b0;
        truncated <= 1'b0;
      end else if (take) begin
        if (token.req_last) begin
          req_done <= 1'b1;
        end
        if (token.marker) begin
          truncated <= 1'b1;
        end
      end
    end
  end

  assign busy = word_valid || (taken != '0) || req_done;

endmodule
