module gw_act_buf_line
  import gw_pkg::*;
  import gw_act_buf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    input logic [ACT_BANKS-1:0][WORD_W-1:0] bus,
    input logic write,
    input logic [BANK_W-1:0] write_bank,
    input logic [POS_W-1:0] write_pos,

    input logic [RING_WORDS-1:0] free,

    input logic [POS_W-1:0] low_pos,
    input logic [POS_W-1:0] high_pos,
    input logic [KCOLS-1:0][OFF_W-1:0] tap_offset,
    input logic [KCOLS-1:0] tap_high,

    output logic ready,
    output logic [KCOLS-1:0][ACT_W-1:0] window
);

  logic [RING_WORDS-1:0][WORD_BYTES-1:0][ACT_W-1:0] words;
  logic [RING_WORDS-1:0] filled;
  logic [WORD_BYTES-1:0][ACT_W-1:0] low_word;
  logic [WORD_BYTES-1:0][ACT_W-1:0] high_word;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      filled <= '0;
    end else begin
      for (int p = 0; p < RING_WORDS; p++) begin
        if (write && (write_pos == POS_W'(p))) begin
          filled[p] <= 1'b1;
        end else if (free[p]) begin
          filled[p] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      words[write_pos] <= bus[write_bank];
    end
  end

  assign ready = filled[low_pos] && filled[high_pos];
  assign low_word = words[low_pos];
  assign high_word = words[high_pos];

  // window bytes
  for (genvar x = 0; x < KCOLS; x++) begin : g_tap
    assign window[x] = tap_high[x] ? high_word[tap_offset[x]] : low_word[tap_offset[x]];
  end

endmodule
