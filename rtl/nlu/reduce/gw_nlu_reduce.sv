module gw_nlu_reduce
  import gw_pkg::*;
  import gw_nlu_pkg::*;
  import gw_nlu_reduce_pkg::*;
(
    input logic clk,
    input logic rst_n,

    gw_nlu_slot_if.reduce_side slot,
    gw_nlu_recip_if.reduce recip,
    gw_nlu_beat_if.source beat,
    gw_nlu_cmd_if.ctl ctl
);

  // hold point, the only stage that may wait
  logic s0_squashed;
  logic s0_wait;
  logic s0_go;
  logic s0_reads_max;
  logic s0_start;
  logic [BANK_AW-1:0] s0_addr;
  logic [VSLOT_SETS-1:0] recip_done;
  reduce_info_t s0_info;

  assign s0_squashed = ctl.squash[slot.layer];
  assign s0_wait = ((slot.pass != PASS_MAX) && !slot.set_ready[slot.tset]) ||
      ((slot.pass == PASS_OUT) && !recip_done[slot.sset]);
  assign slot.ready = s0_squashed || !s0_wait;
  assign s0_go = slot.valid && !s0_squashed && !s0_wait;
  assign s0_reads_max = s0_go && (slot.pass != PASS_ELEM);
  assign s0_start = s0_go && slot.group_start;
  assign s0_addr = bank_addr(slot.sset, slot.slot[SLOT_W-1:LANE_IDX_W]);

  assign s0_info.layer = slot.layer;
  assign s0_info.pass = slot.pass;
  assign s0_info.tset = slot.tset;
  assign s0_info.sset = slot.sset;
  assign s0_info.per_lane = slot.per_lane;
  assign s0_info.group_last = slot.group_last;
  assign s0_info.group_slots = slot.group_slots;
  assign s0_info.slot = slot.slot;
  assign s0_info.lane_valid = slot.lane_valid;
  assign s0_info.row_last = slot.row_last;
  assign s0_info.cmd_last = slot.cmd_last;
  assign s0_info.oslot = slot.oslot;
  assign s0_info.out16 = slot.out16;
  assign s0_info.q = slot.q;
  assign s0_info.zy = slot.zy;

  // maximum of the valid lanes, for per-row slots
  logic [TREE_LEVELS:0][NLU_LANES-1:0][ACT_W-1:0] s0_max_tree;
  logic [ACT_W-1:0] s0_row_max;

  always_comb begin
    s0_max_tree = '0;
    for (int lane = 0; lane < NLU_LANES; lane++) begin
      s0_max_tree[0][lane] = slot.lane_valid[lane] ? slot.code[lane] : MAX_EMPTY;
    end
    for (int level = 1; level <= TREE_LEVELS; level++) begin
      for (int node = 0; node < (NLU_LANES >> level); node++) begin
        s0_max_tree[level][node] =
            code_max(s0_max_tree[level-1][2*node], s0_max_tree[level-1][2*node+1]);
      end
    end
  end

  assign s0_row_max = s0_max_tree[TREE_LEVELS][0];

  // stage 1
  logic s1_valid;
  reduce_info_t s1_info;
  logic [NLU_LANES-1:0][ACT_W-1:0] s1_code;
  logic [ACT_W-1:0] s1_row_max;
  logic [BANK_AW-1:0] s1_addr;
  logic [LANE_IDX_W-1:0] s1_sel;
  logic [BANKS-1:0][ACT_W-1:0] s1_old;
  logic [ACT_W-1:0] s1_old_sel;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.flush) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= s0_go;
    end
  end

  always_ff @(posedge clk) begin
    if (s0_go) begin
      s1_info <= s0_info;
      s1_code <= slot.code;
      s1_row_max <= s0_row_max;
    end
  end

  assign s1_addr = bank_addr(s1_info.sset, s1_info.slot[SLOT_W-1:LANE_IDX_W]);
  assign s1_sel  = s1_info.slot[LANE_IDX_W-1:0];

  // maximum and reciprocal stores, slot j in bank j mod 16
  logic [BANKS-1:0] max_write_en;
  logic [BANK_AW-1:0] max_write_addr;
  logic [BANKS-1:0][ACT_W-1:0] max_write_data;
  logic [BANKS-1:0] max_applied_en;
  logic [BANK_AW-1:0] max_applied_addr;
  logic [BANKS-1:0][ACT_W-1:0] max_applied_data;
  logic [BANKS-1:0][RECIP_ENTRY_W-1:0] recip_rdata;
  logic [BANKS-1:0] recip_we;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    assign recip_we[bank] = recip.res_valid && (recip.res_slot[LANE_IDX_W-1:0] == LANE_IDX_W'(bank));

    gw_nlu_reduce_bank u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .flush(ctl.flush),
        .go(s0_go),
        .group_start(slot.group_start),
        .read_max(s0_reads_max),
        .read_recip(s0_go && (slot.pass == PASS_OUT)),
        .read_addr(s0_addr),
        .start(s0_start),
        .start_set(slot.sset),
        .max_write_en(max_write_en[bank]),
        .max_write_addr(max_write_addr),
        .max_write_data(max_write_data[bank]),
        .max_write_hit(max_write_addr == s1_addr),
        .max_applied_en(max_applied_en[bank]),
        .max_applied_data(max_applied_data[bank]),
        .max_applied_hit(max_applied_addr == s1_addr),
        .old_max(s1_old[bank]),
        .recip_rdata(recip_rdata[bank]),
        .recip_we(recip_we[bank]),
        .recip_waddr(bank_addr(recip.res_set, recip.res_slot[SLOT_W-1:LANE_IDX_W])),
        .recip_wdata({recip.res_norm, recip.res_recip})
    );
  end

  assign s1_old_sel = s1_old[s1_sel];

  // maximum update
  logic s1_max;
  logic [BANKS-1:0] s1_max_en;
  logic [BANKS-1:0][ACT_W-1:0] s1_max_data;

  assign s1_max = s1_valid && (s1_info.pass == PASS_MAX);

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (s1_info.per_lane) begin
        s1_max_en[bank]   = s1_max && s1_info.lane_valid[bank];
        s1_max_data[bank] = code_max(s1_old[bank], s1_code[bank]);
      end else begin
        s1_max_en[bank]   = s1_max && (s1_sel == LANE_IDX_W'(bank));
        s1_max_data[bank] = code_max(s1_old_sel, s1_row_max);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.flush) begin
      max_write_en   <= '0;
      max_applied_en <= '0;
    end else begin
      max_write_en   <= s1_max_en;
      max_applied_en <= max_write_en;
    end
  end

  always_ff @(posedge clk) begin
    max_write_addr   <= s1_addr;
    max_write_data   <= s1_max_data;
    max_applied_addr <= max_write_addr;
    max_applied_data <= max_write_data;
  end

  // stages 2 and 3: table lookup and output beat
  logic sum_valid;
  sum_info_t sum_info;

  gw_nlu_reduce_lookup u_lookup (
      .clk(clk),
      .rst_n(rst_n),
      .flush(ctl.flush),
      .squash(ctl.squash),
      .s1_valid(s1_valid),
      .s1_info(s1_info),
      .s1_code(s1_code),
      .s1_old(s1_old),
      .s1_old_sel(s1_old_sel),
      .recip_rdata(recip_rdata),
      .lookup_valid(slot.lookup_valid),
      .lookup_tset(slot.lookup_tset),
      .lookup_index(slot.lookup_index),
      .lookup_entry(slot.lookup_entry),
      .beat_valid(beat.valid),
      .beat_layer(beat.layer),
      .beat_pass(beat.pass),
      .beat_lane_valid(beat.lane_valid),
      .beat_entry(beat.entry),
      .beat_norm(beat.norm),
      .beat_recip(beat.recip),
      .beat_row_last(beat.row_last),
      .beat_cmd_last(beat.cmd_last),
      .beat_oslot(beat.oslot),
      .beat_out16(beat.out16),
      .beat_q(beat.q),
      .beat_zy(beat.zy),
      .sum_valid(sum_valid),
      .sum_info(sum_info)
  );

  // reciprocals of each set, complete at the last result of its stream
  always_ff @(posedge clk) begin
    if (!rst_n || ctl.flush) begin
      recip_done <= '0;
    end else begin
      for (int set = 0; set < VSLOT_SETS; set++) begin
        if (s0_start && (slot.sset == set[0])) begin
          recip_done[set] <= 1'b0;
        end else if (recip.res_valid && recip.res_last && (recip.res_set == set[0])) begin
          recip_done[set] <= 1'b1;
        end
      end
    end
  end

  // sums and the reciprocal stream
  gw_nlu_reduce_sum u_sum (
      .clk(clk),
      .rst_n(rst_n),
      .flush(ctl.flush),
      .start(s0_start),
      .start_set(slot.sset),
      .in_valid(sum_valid),
      .in_per_lane(sum_info.per_lane),
      .in_lane_valid(sum_info.lane_valid),
      .in_entry(slot.lookup_entry),
      .in_set(sum_info.set),
      .in_slot(sum_info.slot),
      .in_stream(sum_info.stream),
      .in_group_slots(sum_info.group_slots),
      .recip(recip)
  );

endmodule
