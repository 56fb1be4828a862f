module gw_nlu_reduce
  import gw_pkg::*;
  import gw_nlu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    gw_nlu_slot_if.reduce_side slot,
    gw_nlu_recip_if.reduce recip,
    gw_nlu_beat_if.source beat,
    gw_nlu_cmd_if.ctl ctl
);

  localparam int BANKS = NLU_LANES;
  localparam int BANK_DEPTH = VSLOT_SETS * VSLOTS / BANKS;
  localparam int BANK_AW = $clog2(BANK_DEPTH);
  localparam int ROW_AW = SLOT_W - LANE_IDX_W;
  localparam int RECIP_ENTRY_W = NORM_W + RECIP_W;
  localparam int TREE_LEVELS = LANE_IDX_W;
  localparam logic [ACT_W-1:0] MAX_EMPTY = 8'h80;

  // beat fields carried down the pipeline
  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    nlu_pass_e pass;
    logic tset;
    logic sset;
    logic per_lane;
    logic group_last;
    logic [SLOT_W:0] group_slots;
    logic [SLOT_W-1:0] slot;
    logic [NLU_LANES-1:0] lane_valid;
    logic row_last;
    logic cmd_last;
    logic [OSLOT_W-1:0] oslot;
    logic out16;
    logic [Q_W-1:0] q;
    logic [OUT_W-1:0] zy;
  } info_t;

  function automatic logic [BANK_AW-1:0] bank_addr(logic set, logic [ROW_AW-1:0] row);
    return {set, row};
  endfunction

  function automatic logic [ACT_W-1:0] code_max(logic [ACT_W-1:0] a, logic [ACT_W-1:0] b);
    return ($signed(a) > $signed(b)) ? a : b;
  endfunction

  // hold point, the only stage that may wait
  logic s0_squashed;
  logic s0_wait;
  logic s0_go;
  logic s0_reads_max;
  logic s0_start;
  logic [TABLE_SETS-1:0] recip_done;
  info_t s0_info;

  assign s0_squashed = ctl.squash[slot.layer];
  assign s0_wait = ((slot.pass != PASS_MAX) && !slot.set_ready[slot.tset]) ||
      ((slot.pass == PASS_OUT) && !recip_done[slot.sset]);
  assign slot.ready = s0_squashed || !s0_wait;
  assign s0_go = slot.valid && !s0_squashed && !s0_wait;
  assign s0_reads_max = s0_go && (slot.pass != PASS_ELEM);
  assign s0_start = s0_go && slot.group_start;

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

  // slot flags: maximum written, per set and slot
  logic [VSLOT_SETS-1:0][VSLOTS-1:0] max_written;
  logic [NLU_LANES-1:0] s0_written;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      s0_written[bank] = max_written[slot.sset][{
        slot.slot[SLOT_W-1:LANE_IDX_W], LANE_IDX_W'(bank)
      }];
    end
  end

  // maximum and reciprocal stores, slot j in bank j mod 16
  logic [BANKS-1:0][ACT_W-1:0] max_rdata;
  logic [BANKS-1:0][RECIP_ENTRY_W-1:0] recip_rdata;
  logic [BANKS-1:0] max_write_en;
  logic [BANK_AW-1:0] max_write_addr;
  logic [BANKS-1:0][ACT_W-1:0] max_write_data;
  logic [BANKS-1:0] max_applied_en;
  logic [BANK_AW-1:0] max_applied_addr;
  logic [BANKS-1:0][ACT_W-1:0] max_applied_data;
  logic [BANKS-1:0] recip_we;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    gw_ram_rf #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(ACT_W)
    ) u_max (
        .clk(clk),
        .re(s0_reads_max),
        .raddr(bank_addr(slot.sset, slot.slot[SLOT_W-1:LANE_IDX_W])),
        .rdata(max_rdata[bank]),
        .we(max_write_en[bank]),
        .waddr(max_write_addr),
        .wdata(max_write_data[bank])
    );

    assign recip_we[bank] = recip.res_valid && (recip.res_slot[LANE_IDX_W-1:0] == LANE_IDX_W'(bank));

    gw_ram_rf #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(RECIP_ENTRY_W)
    ) u_recip (
        .clk(clk),
        .re(s0_go && (slot.pass == PASS_OUT)),
        .raddr(bank_addr(slot.sset, slot.slot[SLOT_W-1:LANE_IDX_W])),
        .rdata(recip_rdata[bank]),
        .we(recip_we[bank]),
        .waddr(bank_addr(recip.res_set, recip.res_slot[SLOT_W-1:LANE_IDX_W])),
        .wdata({recip.res_norm, recip.res_recip})
    );
  end

  // stage 1: slot maxima with forwarding of the two writes not yet visible to the read
  logic s1_valid;
  info_t s1_info;
  logic [NLU_LANES-1:0][ACT_W-1:0] s1_code;
  logic [NLU_LANES-1:0] s1_written;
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
      s1_written <= slot.group_start ? '0 : s0_written;
      s1_row_max <= s0_row_max;
    end
  end

  assign s1_addr = bank_addr(s1_info.sset, s1_info.slot[SLOT_W-1:LANE_IDX_W]);
  assign s1_sel  = s1_info.slot[LANE_IDX_W-1:0];

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (max_write_en[bank] && (max_write_addr == s1_addr)) begin
        s1_old[bank] = max_write_data[bank];
      end else if (max_applied_en[bank] && (max_applied_addr == s1_addr)) begin
        s1_old[bank] = max_applied_data[bank];
      end else if (s1_written[bank]) begin
        s1_old[bank] = max_rdata[bank];
      end else begin
        s1_old[bank] = MAX_EMPTY;
      end
    end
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

  // flags follow the store writes, and a group start clears its set
  always_ff @(posedge clk) begin
    if (!rst_n || ctl.flush) begin
      max_written <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (max_write_en[bank]) begin
          max_written[max_write_addr[BANK_AW-1]][{
            max_write_addr[ROW_AW-1:0], LANE_IDX_W'(bank)
          }] <= 1'b1;
        end
      end
      if (s0_start) begin
        max_written[slot.sset] <= '0;
      end
    end
  end

  // table index: the distance from the slot maximum, or the code itself
  logic [NLU_LANES-1:0][  TABLE_IDX_W-1:0] s1_index;
  logic [NLU_LANES-1:0][RECIP_ENTRY_W-1:0] s1_recip;

  always_comb begin
    for (int lane = 0; lane < NLU_LANES; lane++) begin
      if (s1_info.pass == PASS_ELEM) begin
        s1_index[lane] = s1_code[lane];
      end else if (s1_info.per_lane) begin
        s1_index[lane] = s1_old[lane] - s1_code[lane];
      end else begin
        s1_index[lane] = s1_old_sel - s1_code[lane];
      end
      s1_recip[lane] = s1_info.per_lane ? recip_rdata[lane] : recip_rdata[s1_sel];
    end
  end

  // stage 2: table lookup
  logic s2_valid;
  info_t s2_info;
  logic [NLU_LANES-1:0][TABLE_IDX_W-1:0] s2_index;
  logic [NLU_LANES-1:0][RECIP_ENTRY_W-1:0] s2_recip;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.flush) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_info  <= s1_info;
      s2_index <= s1_index;
      s2_recip <= s1_recip;
    end
  end

  assign slot.lookup_valid = s2_valid && (s2_info.pass != PASS_MAX);
  assign slot.lookup_tset  = s2_info.tset;
  assign slot.lookup_index = s2_index;

  // stage 3: entries back from the table
  logic s3_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // the table set is spent at the lookup
  info_t s3_info;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NLU_LANES-1:0][RECIP_ENTRY_W-1:0] s3_recip;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.flush) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_info  <= s2_info;
      s3_recip <= s2_recip;
    end
  end

  // output beat: MAX and SUM commands leave only as their empty last beat
  logic s3_lanes_out;

  assign s3_lanes_out = (s3_info.pass == PASS_ELEM) || (s3_info.pass == PASS_OUT);

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.flush) begin
      beat.valid <= 1'b0;
    end else begin
      beat.valid <= s3_valid && (s3_lanes_out || s3_info.cmd_last);
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      beat.layer <= s3_info.layer;
      beat.pass <= s3_info.pass;
      beat.lane_valid <= s3_lanes_out ? s3_info.lane_valid : '0;
      beat.entry <= slot.lookup_entry;
      for (int lane = 0; lane < NLU_LANES; lane++) begin
        beat.norm[lane]  <= s3_recip[lane][RECIP_ENTRY_W-1:RECIP_W];
        beat.recip[lane] <= s3_recip[lane][RECIP_W-1:0];
      end
      beat.row_last <= s3_info.row_last;
      beat.cmd_last <= s3_info.cmd_last;
      beat.oslot <= s3_info.oslot;
      beat.out16 <= s3_info.out16;
      beat.q <= s3_info.q;
      beat.zy <= s3_info.zy;
    end
  end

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
      .in_valid(s3_valid && (s3_info.pass == PASS_SUM)),
      .in_per_lane(s3_info.per_lane),
      .in_lane_valid(s3_info.lane_valid),
      .in_entry(slot.lookup_entry),
      .in_set(s3_info.sset),
      .in_slot(s3_info.slot),
      .in_stream(s3_info.cmd_last && s3_info.group_last),
      .in_group_slots(s3_info.group_slots),
      .recip(recip)
  );

endmodule
