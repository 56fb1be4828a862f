module gw_dma_wr_pack
  import gw_pkg::*;
  import gw_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic word_valid,
    output logic word_ready,
    input wr_word_t word,

    input logic cmd_valid,
    output logic cmd_ready,
    input wr_beat_cmd_t cmd,

    output logic beat_valid,
    input logic beat_ready,
    output wr_beat_t beat,

    output logic busy
);

  localparam int OCC_W = WR_PACK_W + 1;
  localparam int TAKE_W = LANE_W + 1;

  // row bytes back to back, with row tails dropped
  logic [WR_PACK_BYTES-1:0][7:0] bytes;
  logic [OCC_W-1:0] occupied;
  logic [WR_PACK_W-1:0] wr_ptr;
  logic [WR_PACK_W-1:0] rd_ptr;

  logic append;
  logic [OCC_W-1:0] room;
  logic extract;
  logic [TAKE_W-1:0] take;
  logic [WR_PACK_W-1:0] rotate;
  logic [WORD_BYTES-1:0][7:0] word_bytes;

  assign word_bytes = word.data;
  assign take = TAKE_W'(cmd.hi) - TAKE_W'(cmd.lo) + 1'b1;

  assign extract = cmd_valid && beat_ready && (occupied >= OCC_W'(take));
  // bytes freed by this cycle's beat can take the next word
  assign room = OCC_W'(WR_PACK_BYTES) - occupied + (extract ? OCC_W'(take) : '0);
  assign append = word_valid && (OCC_W'(word.count) <= room);
  assign word_ready = append;
  assign cmd_ready = extract;

  // lane b of the beat takes stream byte rd_ptr + b - lo
  assign rotate = rd_ptr - WR_PACK_W'(cmd.lo);
  always_comb begin
    beat = '0;
    beat.layer = cmd.layer;
    beat.last = cmd.last;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      if ((LANE_W'(b) >= cmd.lo) && (LANE_W'(b) <= cmd.hi)) begin
        beat.data[8*b+:8] = bytes[WR_PACK_W'(rotate+WR_PACK_W'(b))];
        beat.strb[b] = 1'b1;
      end
    end
  end
  assign beat_valid = extract;

  // payload needs no reset
  always_ff @(posedge clk) begin
    if (append) begin
      for (int q = 0; q < WR_PACK_BYTES; q++) begin
        if (32'(WR_PACK_W'(WR_PACK_W'(q) - wr_ptr)) < 32'(word.count)) begin
          bytes[q] <= word_bytes[WORD_LANE_W'(WR_PACK_W'(q)-wr_ptr)];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      occupied <= '0;
      wr_ptr   <= '0;
      rd_ptr   <= '0;
    end else begin
      occupied <= occupied + (append ? OCC_W'(word.count) : '0) - (extract ? OCC_W'(take) : '0);
      if (append) begin
        wr_ptr <= wr_ptr + WR_PACK_W'(word.count);
      end
      if (extract) begin
        rd_ptr <= rd_ptr + WR_PACK_W'(take);
      end
    end
  end

  assign busy = (occupied != '0);

endmodule
