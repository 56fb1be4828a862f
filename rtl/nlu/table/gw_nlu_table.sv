module gw_nlu_table
  import gw_pkg::*;
  import gw_nlu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    gw_fill_if.sink fill,
    gw_nlu_cmd_if.dp cmd,
    gw_nlu_twrite_if.store twrite,
    gw_nlu_slot_if.table_side slot
);

  localparam int CMD_DEPTH = 4;
  localparam int CMD_W = $bits(nlu_cmd_t);
  localparam int BEAT_BYTES = NLU_LANES;
  localparam int OFFSET_W = ROW_BYTES_W + 1;

  // command queue
  logic head_valid;
  logic head_pop;
  logic head_squashed;
  logic [CMD_W-1:0] head_bits;
  /* verilator lint_off UNUSEDSIGNAL */
  // rows are counted by the fill's line ends, and the queue depth is not needed
  nlu_cmd_t head;
  logic [$clog2(CMD_DEPTH+1)-1:0] cmd_count;
  /* verilator lint_on UNUSEDSIGNAL */

  gw_fifo #(
      .WIDTH(CMD_W),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(cmd.flush),
      .in_valid(cmd.valid),
      .in_ready(cmd.ready),
      .in_data(cmd.cmd),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data(head_bits),
      .count(cmd_count)
  );

  assign head = nlu_cmd_t'(head_bits);
  assign head_squashed = cmd.squash[head.layer];

  // word register
  logic word_valid;
  logic word_high;
  logic [WORD_W-1:0] word_data;
  logic word_line_end;
  logic word_req_end;
  logic [LAYER_W-1:0] word_layer;
  logic word_squashed;
  logic word_done;

  /* verilator lint_off UNUSEDSIGNAL */
  // input words carry no store address, and an erroneous word fails its descriptor elsewhere
  logic unused_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  assign unused_fill = ^{fill.addr, fill.err};
  assign word_squashed = cmd.squash[word_layer];
  assign fill.ready = !word_valid || word_done;

  // row position of the head command
  logic [OFFSET_W-1:0] row_offset;
  logic [SLOT_W-1:0] row_step;
  logic cmd_started;

  // beat cut from the word register
  logic advance;
  logic beat_take;
  logic [OFFSET_W-1:0] beat_offset;
  logic [OFFSET_W-1:0] high_offset;
  logic high_has_bytes;
  logic beat_word_last;
  logic [NLU_LANES-1:0] beat_lanes;
  logic [NLU_LANES-1:0][ACT_W-1:0] beat_codes;
  logic [SLOT_W-1:0] beat_slot;

  assign advance = !slot.valid || slot.ready;
  assign beat_take = advance && word_valid && !word_squashed && head_valid && !head_squashed;

  assign high_offset = row_offset + OFFSET_W'(BEAT_BYTES);
  assign high_has_bytes = high_offset < OFFSET_W'(head.row_bytes);
  assign beat_offset = word_high ? high_offset : row_offset;
  assign beat_word_last = word_high || !high_has_bytes;
  assign beat_codes = word_high ? word_data[WORD_W-1:WORD_W/2] : word_data[WORD_W/2-1:0];

  always_comb begin
    for (int lane = 0; lane < NLU_LANES; lane++) begin
      beat_lanes[lane] = (beat_offset + OFFSET_W'(lane)) < OFFSET_W'(head.row_bytes);
    end
  end

  // lane j of a per-lane beat uses the beat slot plus j, since base and step are multiples of 16
  always_comb begin
    beat_slot = head.slot_base + row_step;
    if (head.per_lane) begin
      beat_slot = beat_slot + {beat_offset[SLOT_W-1:LANE_IDX_W], LANE_IDX_W'(0)};
    end
  end

  assign word_done = word_valid && (word_squashed || (beat_take && beat_word_last));
  assign head_pop  = head_valid && (head_squashed || (beat_take && beat_word_last && word_req_end));

  // a word stays for its high beat
  always_ff @(posedge clk) begin
    if (!rst_n || cmd.flush) begin
      word_valid <= 1'b0;
      word_high  <= 1'b0;
    end else if (fill.valid && fill.ready) begin
      word_valid <= 1'b1;
      word_high  <= 1'b0;
    end else if (word_done) begin
      word_valid <= 1'b0;
      word_high  <= 1'b0;
    end else if (beat_take) begin
      word_high <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (fill.valid && fill.ready) begin
      word_data <= fill.data;
      word_line_end <= fill.line_end;
      word_req_end <= fill.req_end;
      word_layer <= fill.layer;
    end
  end

  // row walk of the head command
  always_ff @(posedge clk) begin
    if (!rst_n || cmd.flush || head_pop) begin
      row_offset  <= '0;
      row_step    <= '0;
      cmd_started <= 1'b0;
    end else if (beat_take) begin
      cmd_started <= 1'b1;
      if (beat_word_last && word_line_end) begin
        row_offset <= '0;
        row_step   <= row_step + SLOT_W'(head.slot_step);
      end else if (beat_word_last) begin
        row_offset <= row_offset + OFFSET_W'(WORD_BYTES);
      end
    end
  end

  // beat register
  always_ff @(posedge clk) begin
    if (!rst_n || cmd.flush) begin
      slot.valid <= 1'b0;
    end else if (advance) begin
      slot.valid <= beat_take;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_take) begin
      slot.layer <= head.layer;
      slot.pass <= head.pass;
      slot.tset <= head.tset;
      slot.sset <= head.sset;
      slot.per_lane <= head.per_lane;
      slot.group_start <= (head.pass == PASS_MAX) && head.group_first && !cmd_started;
      slot.group_last <= head.group_last;
      slot.group_slots <= head.group_slots;
      slot.slot <= beat_slot;
      slot.lane_valid <= beat_lanes;
      slot.code <= beat_codes;
      slot.row_last <= word_line_end && beat_word_last;
      slot.cmd_last <= word_req_end && beat_word_last;
      slot.oslot <= head.oslot;
      slot.out16 <= head.out16;
      slot.q <= head.q;
      slot.zy <= head.zy;
    end
  end

  // function table copies
  gw_nlu_table_store u_store (
      .clk(clk),
      .twrite(twrite),
      .lookup_valid(slot.lookup_valid),
      .lookup_tset(slot.lookup_tset),
      .lookup_index(slot.lookup_index),
      .lookup_entry(slot.lookup_entry)
  );

  assign slot.set_ready = twrite.set_ready;

endmodule
