module gw_nlu_table_flat
  import gw_pkg::*;
  import gw_nlu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // input words
    input logic fill_valid,
    output logic fill_ready,
    input logic [STORE_AW-1:0] fill_addr,
    input logic [WORD_W-1:0] fill_data,
    input logic fill_line_end,
    input logic fill_req_end,
    input logic [LAYER_W-1:0] fill_layer,
    input logic fill_err,
    // commands
    input logic cmd_valid,
    output logic cmd_ready,
    input nlu_cmd_t cmd,
    input logic [QUEUE_DEPTH-1:0] squash,
    input logic flush,
    // table writes
    input logic twrite_valid,
    input logic [TSET_W-1:0] twrite_tset,
    input logic [TABLE_IDX_W-1:0] twrite_index,
    input logic [ENTRY_W-1:0] twrite_entry,
    input logic [TABLE_SETS-1:0] twrite_set_ready,
    // beats
    output logic slot_valid,
    input logic slot_ready,
    output logic [LAYER_W-1:0] slot_layer,
    output nlu_pass_e slot_pass,
    output logic [TSET_W-1:0] slot_tset,
    output logic slot_sset,
    output logic slot_per_lane,
    output logic slot_group_start,
    output logic slot_group_last,
    output logic [SLOT_W:0] slot_group_slots,
    output logic [SLOT_W-1:0] slot_slot,
    output logic [NLU_LANES-1:0] slot_lane_valid,
    output logic [NLU_LANES-1:0][ACT_W-1:0] slot_code,
    output logic slot_row_last,
    output logic slot_cmd_last,
    output logic [OSLOT_W-1:0] slot_oslot,
    output logic slot_out16,
    output logic [Q_W-1:0] slot_q,
    output logic [OUT_W-1:0] slot_zy,
    // lookups
    input logic lookup_valid,
    input logic [TSET_W-1:0] lookup_tset,
    input logic [NLU_LANES-1:0][TABLE_IDX_W-1:0] lookup_index,
    output logic [NLU_LANES-1:0][ENTRY_W-1:0] lookup_entry,
    output logic [TABLE_SETS-1:0] set_ready
);

  gw_fill_if fill_bus ();
  gw_nlu_cmd_if cmd_bus ();
  gw_nlu_twrite_if twrite_bus ();
  gw_nlu_slot_if slot_bus ();

  // input words
  assign fill_bus.valid = fill_valid;
  assign fill_ready = fill_bus.ready;
  assign fill_bus.addr = fill_addr;
  assign fill_bus.data = fill_data;
  assign fill_bus.line_end = fill_line_end;
  assign fill_bus.req_end = fill_req_end;
  assign fill_bus.layer = fill_layer;
  assign fill_bus.err = fill_err;

  // commands
  assign cmd_bus.valid = cmd_valid;
  assign cmd_ready = cmd_bus.ready;
  assign cmd_bus.cmd = cmd;
  assign cmd_bus.squash = squash;
  assign cmd_bus.flush = flush;

  // table writes
  assign twrite_bus.valid = twrite_valid;
  assign twrite_bus.tset = twrite_tset;
  assign twrite_bus.index = twrite_index;
  assign twrite_bus.entry = twrite_entry;
  assign twrite_bus.set_ready = twrite_set_ready;

  // beats
  assign slot_valid = slot_bus.valid;
  assign slot_bus.ready = slot_ready;
  assign slot_layer = slot_bus.layer;
  assign slot_pass = slot_bus.pass;
  assign slot_tset = slot_bus.tset;
  assign slot_sset = slot_bus.sset;
  assign slot_per_lane = slot_bus.per_lane;
  assign slot_group_start = slot_bus.group_start;
  assign slot_group_last = slot_bus.group_last;
  assign slot_group_slots = slot_bus.group_slots;
  assign slot_slot = slot_bus.slot;
  assign slot_lane_valid = slot_bus.lane_valid;
  assign slot_code = slot_bus.code;
  assign slot_row_last = slot_bus.row_last;
  assign slot_cmd_last = slot_bus.cmd_last;
  assign slot_oslot = slot_bus.oslot;
  assign slot_out16 = slot_bus.out16;
  assign slot_q = slot_bus.q;
  assign slot_zy = slot_bus.zy;

  // lookups
  assign slot_bus.lookup_valid = lookup_valid;
  assign slot_bus.lookup_tset = lookup_tset;
  assign slot_bus.lookup_index = lookup_index;
  assign lookup_entry = slot_bus.lookup_entry;
  assign set_ready = slot_bus.set_ready;

  gw_nlu_table u_table (
      .clk(clk),
      .rst_n(rst_n),
      .fill(fill_bus.sink),
      .cmd(cmd_bus.dp),
      .twrite(twrite_bus.store),
      .slot(slot_bus.table_side)
  );

endmodule
