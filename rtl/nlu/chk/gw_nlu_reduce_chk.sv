module gw_nlu_reduce_chk
  import gw_pkg::*;
  import gw_nlu_pkg::*;
#(
    parameter int SUM_STAGES = 9
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [QUEUE_DEPTH-1:0] squash,

    input logic slot_valid,
    input logic slot_ready,
    input nlu_pass_e slot_pass,
    input logic [TSET_W-1:0] slot_tset,
    input logic slot_sset,
    input logic [LAYER_W-1:0] slot_layer,
    input logic [TABLE_SETS-1:0] set_ready,
    input logic [VSLOT_SETS-1:0] recip_done,
    input logic s0_go,
    input logic s0_start,

    input logic s1_valid,
    input logic s1_max,
    input logic s1_sset,
    input logic s2_valid,
    input logic s3_valid,
    input logic s3_out,
    input logic max_write_valid,
    input logic max_write_set,
    input logic max_applied_valid,
    input logic max_applied_set,
    input logic [SUM_STAGES-1:0] sum_stage_valid,
    input logic [SUM_STAGES-1:0] sum_stage_set,
    input logic stream_active,
    input logic stream_set,
    input logic stream_start,
    input logic stream_push,
    input logic stream_room,

    input logic beat_valid,
    input nlu_pass_e beat_pass,
    input logic [LAYER_W-1:0] beat_layer,
    input logic [NLU_LANES-1:0] beat_lane_valid,
    input logic beat_row_last,
    input logic beat_cmd_last,

    input logic sum_valid,
    input logic sum_ready,
    input logic sum_set,
    input logic [SLOT_W-1:0] sum_slot,
    input logic sum_last,
    input logic [SUM_W-1:0] sum,
    input logic res_valid,
    input logic res_set,
    input logic [SLOT_W-1:0] res_slot,
    input logic res_last
);

  localparam int PENDING_W = SLOT_W + 2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n || flush);

  // a beat is held only for its table set or its reciprocals
  assert property (slot_valid && !slot_ready |->
      !squash[slot_layer] && slot_pass != PASS_MAX &&
      (!set_ready[slot_tset] || (slot_pass == PASS_OUT && !recip_done[slot_sset])));
  assert property (s0_go |-> slot_pass == PASS_MAX || set_ready[slot_tset]);
  assert property (s0_go && slot_pass == PASS_OUT |-> recip_done[slot_sset]);

  // no stage after the hold stage stalls
  assert property (s1_valid |=> s2_valid);
  assert property (s2_valid |=> s3_valid);
  assert property (s3_out |=> beat_valid);
  assert property (!s3_out |=> !beat_valid);
  assert property (s0_go |=> s1_valid);
  assert property (!s0_go |=> !s1_valid);

  // a group start finds no write of its set in flight and its reciprocals spent
  assert property (s0_start |-> slot_pass == PASS_MAX);
  assert property (s0_start |-> !(s1_max && s1_sset == slot_sset));
  assert property (s0_start |-> !(max_write_valid && max_write_set == slot_sset));
  assert property (s0_start |-> !(max_applied_valid && max_applied_set == slot_sset));
  for (genvar stage = 0; stage < SUM_STAGES; stage++) begin : g_sum_stage
    assert property (s0_start |-> !(sum_stage_valid[stage] && sum_stage_set[stage] == slot_sset));
  end
  assert property (s0_start |-> !(stream_active && stream_set == slot_sset));

  // one stream at a time, and never more reads than room in its queue
  assert property (stream_start |-> !stream_active);
  assert property (stream_push |-> stream_room);

  // beats leave in command order: a command's beats share its layer and pass
  logic open_cmd;
  nlu_pass_e open_pass;
  logic [LAYER_W-1:0] open_layer;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      open_cmd <= 1'b0;
    end else if (beat_valid) begin
      open_cmd   <= !beat_cmd_last;
      open_pass  <= beat_pass;
      open_layer <= beat_layer;
    end
  end

  assert property (beat_valid && open_cmd && !squash[beat_layer] |->
      beat_pass == open_pass && beat_layer == open_layer);
  assert property (beat_valid && (beat_pass == PASS_MAX || beat_pass == PASS_SUM) |->
      beat_lane_valid == '0 && beat_cmd_last && beat_row_last);
  assert property (beat_valid && (beat_pass == PASS_ELEM || beat_pass == PASS_OUT) |->
      beat_lane_valid[0]);
  assert property (beat_valid && beat_cmd_last |-> beat_row_last);

  // sums hold until taken, and run from slot 0 in order
  assert property (sum_valid && !sum_ready |=> sum_valid && $stable(
      sum
  ) && $stable(
      sum_slot
  ) && $stable(
      sum_set
  ) && $stable(
      sum_last
  ));

  logic [SLOT_W-1:0] sum_next;
  logic [SLOT_W-1:0] res_next;
  logic res_next_set;
  logic [PENDING_W-1:0] pending;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      sum_next <= '0;
      res_next <= '0;
      pending  <= '0;
    end else begin
      if (sum_valid && sum_ready) begin
        sum_next <= sum_last ? '0 : sum_slot + 1'b1;
        res_next_set <= sum_set;
      end
      if (res_valid) begin
        res_next <= res_last ? '0 : res_slot + 1'b1;
      end
      pending <= pending + PENDING_W'(sum_valid && sum_ready) - PENDING_W'(res_valid);
    end
  end

  assert property (sum_valid |-> sum_slot == sum_next);

  // results come back in the order of the sums, never ahead of them
  assert property (res_valid |-> res_slot == res_next);
  assert property (res_valid |-> pending != '0);
  assert property (res_valid |-> res_set == res_next_set);

  // A stream starts only once the last result of the one before has come back. The
  // sequencer's pass order relies on this, because a new stream would take over the stream
  // counter and leave the OUT beats of the old set waiting.
  logic stream_open;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stream_open <= 1'b0;
    end else if (stream_start) begin
      stream_open <= 1'b1;
    end else if (res_valid && res_last) begin
      stream_open <= 1'b0;
    end
  end

  assert property (stream_start |-> !stream_open || (res_valid && res_last));

endmodule

bind gw_nlu_reduce gw_nlu_reduce_chk #(
    .SUM_STAGES(9)
) u_gw_nlu_reduce_chk (
    .clk(clk),
    .rst_n(rst_n),
    .flush(ctl.flush),
    .squash(ctl.squash),
    .slot_valid(slot.valid),
    .slot_ready(slot.ready),
    .slot_pass(slot.pass),
    .slot_tset(slot.tset),
    .slot_sset(slot.sset),
    .slot_layer(slot.layer),
    .set_ready(slot.set_ready),
    .recip_done(recip_done),
    .s0_go(s0_go),
    .s0_start(s0_start),
    .s1_valid(s1_valid),
    .s1_max(s1_max),
    .s1_sset(s1_info.sset),
    .s2_valid(u_lookup.s2_valid),
    .s3_valid(u_lookup.s3_valid),
    .s3_out(u_lookup.s3_valid && (u_lookup.s3_lanes_out || u_lookup.s3_info.cmd_last)),
    .max_write_valid(|max_write_en),
    .max_write_set(max_write_addr[$bits(max_write_addr)-1]),
    .max_applied_valid(|max_applied_en),
    .max_applied_set(max_applied_addr[$bits(max_applied_addr)-1]),
    .sum_stage_valid({
      u_lookup.sum_valid,
      u_sum.u_tree.tree_valid,
      u_sum.low_valid,
      u_sum.high_valid,
      u_sum.write_valid
    }),
    .sum_stage_set({
      u_lookup.s3_info.sset,
      u_sum.u_tree.tree_info[4].set,
      u_sum.u_tree.tree_info[3].set,
      u_sum.u_tree.tree_info[2].set,
      u_sum.u_tree.tree_info[1].set,
      u_sum.u_tree.tree_info[0].set,
      u_sum.low_set,
      u_sum.high_set,
      u_sum.write_set
    }),
    .stream_active(u_sum.stream_active),
    .stream_set(u_sum.stream_set),
    .stream_start(u_sum.write_valid && u_sum.write_stream),
    .stream_push(u_sum.stream_read_valid),
    .stream_room(u_sum.stream_in_ready),
    .beat_valid(beat.valid),
    .beat_pass(beat.pass),
    .beat_layer(beat.layer),
    .beat_lane_valid(beat.lane_valid),
    .beat_row_last(beat.row_last),
    .beat_cmd_last(beat.cmd_last),
    .sum_valid(recip.sum_valid),
    .sum_ready(recip.sum_ready),
    .sum_set(recip.sum_set),
    .sum_slot(recip.sum_slot),
    .sum_last(recip.sum_last),
    .sum(recip.sum),
    .res_valid(recip.res_valid),
    .res_set(recip.res_set),
    .res_slot(recip.res_slot),
    .res_last(recip.res_last)
);
