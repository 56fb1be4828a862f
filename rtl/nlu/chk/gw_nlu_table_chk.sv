module gw_nlu_table_chk
  import gw_pkg::*;
  import gw_nlu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [QUEUE_DEPTH-1:0] squash,

    input logic fill_valid,
    input logic fill_ready,
    input logic [WORD_W-1:0] fill_data,
    input logic fill_line_end,
    input logic fill_req_end,
    input logic [LAYER_W-1:0] fill_layer,

    input logic word_valid,
    input logic word_squashed,
    input logic word_done,
    input logic [LAYER_W-1:0] word_layer,
    input logic word_line_end,
    input logic word_req_end,
    input logic head_valid,
    input logic head_squashed,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the row shape of the command is checked
    input nlu_cmd_t head,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic advance,
    input logic beat_take,
    input logic beat_word_last,
    input logic [ROW_BYTES_W:0] row_offset,

    input logic slot_valid,
    input logic slot_ready,
    input logic [LAYER_W-1:0] slot_layer,
    input logic [SLOT_W-1:0] slot_slot,
    input logic slot_per_lane,
    input logic [NLU_LANES-1:0] slot_lane_valid,
    input logic [NLU_LANES-1:0][ACT_W-1:0] slot_code,
    input logic slot_row_last,
    input logic slot_cmd_last,

    input logic twrite_valid,
    input logic [TSET_W-1:0] twrite_tset,
    input logic [TABLE_SETS-1:0] set_ready,

    input logic lookup_valid,
    input logic [TSET_W-1:0] lookup_tset
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  localparam int OFFSET_W = ROW_BYTES_W + 1;

  // the fill source holds a word until it is taken, except one of a squashed layer
  assert property (fill_valid && !fill_ready && !squash[fill_layer] |=> fill_valid);
  assert property (fill_valid && !fill_ready && !squash[fill_layer] |=> $stable(
      fill_data
  ) && $stable(
      fill_layer
  ) && $stable(
      fill_line_end
  ) && $stable(
      fill_req_end
  ));

  // a word is refused only while the word register holds one that cannot move on
  assert property (!fill_ready |-> word_valid && !word_done);
  assert property (word_valid && word_squashed |-> word_done);
  assert property (word_valid && !word_squashed && head_valid && !head_squashed && advance
      |-> beat_take);

  // words belong to the head command, and its line ends fall where its row length says
  assert property (beat_take |-> word_layer == head.layer);
  assert property (beat_take && beat_word_last |->
      word_line_end == (row_offset + OFFSET_W'(WORD_BYTES) >= OFFSET_W'(head.row_bytes)));
  assert property (beat_take && word_req_end |-> word_line_end);

  // rows of a command, counted against its row count
  logic [ROWS_W-1:0] rows_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || (head_valid && head_squashed)) begin
      rows_seen <= '0;
    end else if (beat_take && beat_word_last && word_line_end) begin
      rows_seen <= word_req_end ? '0 : rows_seen + 1'b1;
    end
  end

  assert property (beat_take && beat_word_last && word_req_end |-> rows_seen + 1'b1 == head.rows);
  assert property (beat_take && beat_word_last && word_line_end && !word_req_end
      |-> rows_seen + 1'b1 < head.rows);

  // beats held at the hold stage keep their content
  assert property (slot_valid && !slot_ready |=> slot_valid);
  assert property (slot_valid && !slot_ready |=> $stable(
      slot_code
  ) && $stable(
      slot_slot
  ) && $stable(
      slot_lane_valid
  ) && $stable(
      slot_layer
  ) && $stable(
      slot_cmd_last
  ));

  // lanes are valid from lane 0 up, and a beat has at least one
  assert property (slot_valid |-> slot_lane_valid[0]);
  assert property (slot_valid |-> ((slot_lane_valid + 1'b1) & slot_lane_valid) == '0);
  assert property (slot_valid && !slot_row_last |-> &slot_lane_valid);
  assert property (slot_valid && slot_cmd_last |-> slot_row_last);

  // per-lane slots start at a multiple of 16
  assert property (slot_valid && slot_per_lane |-> slot_slot[LANE_IDX_W-1:0] == '0);

  // a set is filled only while it is not readable, which it may become with its last entry
  assert property (twrite_valid && set_ready[twrite_tset] |=>
      !(twrite_valid && (twrite_tset == $past(
      twrite_tset
  ))));

  // no lookup of a set while it is written
  assert property (lookup_valid |-> !(twrite_valid && twrite_tset == lookup_tset));

endmodule

bind gw_nlu_table gw_nlu_table_chk u_gw_nlu_table_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(cmd.flush),
    .squash(cmd.squash),
    .fill_valid(fill.valid),
    .fill_ready(fill.ready),
    .fill_data(fill.data),
    .fill_line_end(fill.line_end),
    .fill_req_end(fill.req_end),
    .fill_layer(fill.layer),
    .word_valid(word_valid),
    .word_squashed(word_squashed),
    .word_done(word_done),
    .word_layer(word_layer),
    .word_line_end(word_line_end),
    .word_req_end(word_req_end),
    .head_valid(head_valid),
    .head_squashed(head_squashed),
    .head(head),
    .advance(advance),
    .beat_take(beat_take),
    .beat_word_last(beat_word_last),
    .row_offset(row_offset),
    .slot_valid(slot.valid),
    .slot_ready(slot.ready),
    .slot_layer(slot.layer),
    .slot_slot(slot.slot),
    .slot_per_lane(slot.per_lane),
    .slot_lane_valid(slot.lane_valid),
    .slot_code(slot.code),
    .slot_row_last(slot.row_last),
    .slot_cmd_last(slot.cmd_last),
    .twrite_valid(twrite.valid),
    .twrite_tset(twrite.tset),
    .set_ready(twrite.set_ready),
    .lookup_valid(slot.lookup_valid),
    .lookup_tset(slot.lookup_tset)
);
