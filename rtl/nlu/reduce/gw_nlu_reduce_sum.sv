module gw_nlu_reduce_sum
  import gw_pkg::*;
  import gw_nlu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // group start, from the hold stage
    input logic start,
    input logic start_set,

    // looked-up SUM beats
    input logic in_valid,
    input logic in_per_lane,
    input logic [NLU_LANES-1:0] in_lane_valid,
    input logic [NLU_LANES-1:0][ENTRY_W-1:0] in_entry,
    input logic in_set,
    input logic [SLOT_W-1:0] in_slot,
    input logic in_stream,
    input logic [SLOT_W:0] in_group_slots,

    gw_nlu_recip_if.reduce recip
);

  localparam int BANKS = NLU_LANES;
  localparam int BANK_DEPTH = VSLOT_SETS * VSLOTS / BANKS;
  localparam int BANK_AW = $clog2(BANK_DEPTH);
  localparam int ROW_AW = SLOT_W - LANE_IDX_W;
  localparam int TREE_LEVELS = LANE_IDX_W;
  localparam int INC_W = ENTRY_W + TREE_LEVELS;
  localparam int LOW_W = 28;
  localparam int HIGH_W = SUM_W - LOW_W;
  localparam int STREAM_DEPTH = 4;
  localparam int STREAM_W = 1 + SLOT_W + 1 + SUM_W;

  typedef struct packed {
    logic per_lane;
    logic [NLU_LANES-1:0] lane_valid;
    logic set;
    logic [SLOT_W-1:0] slot;
    logic stream;
    logic [SLOT_W:0] group_slots;
  } info_t;

  // adder tree: a per-row beat folds its lanes in place, one level per stage
  logic [TREE_LEVELS:0] tree_valid;
  info_t [TREE_LEVELS:0] tree_info;
  logic [TREE_LEVELS:0][NLU_LANES-1:0][INC_W-1:0] tree_value;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      tree_valid <= '0;
    end else begin
      tree_valid <= {tree_valid[TREE_LEVELS-1:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      tree_info[0].per_lane <= in_per_lane;
      tree_info[0].lane_valid <= in_lane_valid;
      tree_info[0].set <= in_set;
      tree_info[0].slot <= in_slot;
      tree_info[0].stream <= in_stream;
      tree_info[0].group_slots <= in_group_slots;
      for (int lane = 0; lane < NLU_LANES; lane++) begin
        tree_value[0][lane] <= in_lane_valid[lane] ? INC_W'(in_entry[lane]) : '0;
      end
    end
  end

  for (genvar level = 1; level <= TREE_LEVELS; level++) begin : g_tree
    always_ff @(posedge clk) begin
      if (tree_valid[level-1]) begin
        tree_info[level] <= tree_info[level-1];
        for (int node = 0; node < NLU_LANES; node++) begin
          if (tree_info[level-1].per_lane) begin
            tree_value[level][node] <= tree_value[level-1][node];
          end else if (node < (NLU_LANES >> level)) begin
            tree_value[level][node] <= tree_value[level-1][2*node] + tree_value[level-1][2*node+1];
          end else begin
            tree_value[level][node] <= '0;
          end
        end
      end
    end
  end

  // read stage: one slot per lane, or the row slot in its own bank
  logic r_valid;
  info_t r_info;
  logic [BANKS-1:0] r_en;
  logic [BANK_AW-1:0] r_addr;
  logic [BANKS-1:0][INC_W-1:0] r_inc;

  assign r_valid = tree_valid[TREE_LEVELS];
  assign r_info  = tree_info[TREE_LEVELS];
  assign r_addr  = {r_info.set, r_info.slot[SLOT_W-1:LANE_IDX_W]};

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (r_info.per_lane) begin
        r_en[bank]  = r_valid && r_info.lane_valid[bank];
        r_inc[bank] = tree_value[TREE_LEVELS][bank];
      end else begin
        r_en[bank]  = r_valid && (r_info.slot[LANE_IDX_W-1:0] == LANE_IDX_W'(bank));
        r_inc[bank] = tree_value[TREE_LEVELS][0];
      end
    end
  end

  // sum store, shared by the accumulation and the reciprocal stream
  logic [VSLOT_SETS-1:0][VSLOTS-1:0] sum_written;
  logic [BANKS-1:0] store_re;
  logic [BANKS-1:0][BANK_AW-1:0] store_raddr;
  logic [BANKS-1:0][SUM_W-1:0] store_rdata;
  logic [BANKS-1:0] w_en;
  logic [BANK_AW-1:0] w_addr;
  logic [BANKS-1:0][SUM_W-1:0] w_data;
  logic stream_issue;
  logic [SLOT_W-1:0] stream_slot;
  logic stream_set;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      store_re[bank] = r_en[bank] ||
          (stream_issue && (stream_slot[LANE_IDX_W-1:0] == LANE_IDX_W'(bank)));
      store_raddr[bank] = r_en[bank] ? r_addr : {stream_set, stream_slot[SLOT_W-1:LANE_IDX_W]};
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    gw_ram_rf #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(SUM_W)
    ) u_sum (
        .clk(clk),
        .re(store_re[bank]),
        .raddr(store_raddr[bank]),
        .rdata(store_rdata[bank]),
        .we(w_en[bank]),
        .waddr(w_addr),
        .wdata(w_data[bank])
    );
  end

  // accumulate, low half: the sum add is split so that each half closes its loop in one cycle
  logic a_valid;
  logic a_stream;
  logic a_set;
  logic [SLOT_W:0] a_group_slots;
  logic [BANKS-1:0] a_en;
  logic [BANK_AW-1:0] a_addr;
  logic [BANKS-1:0][INC_W-1:0] a_inc;
  logic [BANKS-1:0] a_written;
  logic b_valid;
  logic b_stream;
  logic b_set;
  logic [SLOT_W:0] b_group_slots;
  logic [BANKS-1:0] b_en;
  logic [BANK_AW-1:0] b_addr;
  logic [BANKS-1:0][LOW_W:0] b_low;
  logic [BANKS-1:0][HIGH_W-1:0] b_high_old;
  logic [BANKS-1:0] b_high_prev;
  logic [BANKS-1:0][HIGH_W-1:0] b_high_inc;
  logic w_valid;
  logic w_stream;
  logic w_set;
  logic [SLOT_W:0] w_group_slots;
  logic [BANKS-1:0] w2_en;
  logic [BANK_AW-1:0] w2_addr;
  logic [BANKS-1:0][SUM_W-1:0] w2_data;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      a_valid <= 1'b0;
      a_en <= '0;
    end else begin
      a_valid <= r_valid;
      a_en <= r_en;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid) begin
      a_stream <= r_info.stream;
      a_set <= r_info.set;
      a_group_slots <= r_info.group_slots;
      a_addr <= r_addr;
      a_inc <= r_inc;
      for (int bank = 0; bank < BANKS; bank++) begin
        a_written[bank] <= sum_written[r_info.set][{
          r_info.slot[SLOT_W-1:LANE_IDX_W], LANE_IDX_W'(bank)
        }];
      end
    end
  end

  // the read misses the writes of the three beats ahead, so their results are forwarded
  logic [BANKS-1:0][LOW_W-1:0] a_low_old;
  logic [BANKS-1:0][HIGH_W-1:0] a_high_old;
  logic [BANKS-1:0] a_hit_b;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      logic [SUM_W-1:0] visible;
      if (w_en[bank] && (w_addr == a_addr)) begin
        visible = w_data[bank];
      end else if (w2_en[bank] && (w2_addr == a_addr)) begin
        visible = w2_data[bank];
      end else if (a_written[bank]) begin
        visible = store_rdata[bank];
      end else begin
        visible = '0;
      end
      a_hit_b[bank] = b_en[bank] && (b_addr == a_addr);
      a_low_old[bank] = a_hit_b[bank] ? b_low[bank][LOW_W-1:0] : visible[LOW_W-1:0];
      a_high_old[bank] = visible[SUM_W-1:LOW_W];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      b_valid <= 1'b0;
      b_en <= '0;
    end else begin
      b_valid <= a_valid;
      b_en <= a_en;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid) begin
      b_stream <= a_stream;
      b_set <= a_set;
      b_group_slots <= a_group_slots;
      b_addr <= a_addr;
      for (int bank = 0; bank < BANKS; bank++) begin
        b_low[bank] <= {1'b0, a_low_old[bank]} + {1'b0, a_inc[bank][LOW_W-1:0]};
        b_high_old[bank] <= a_high_old[bank];
        b_high_prev[bank] <= a_hit_b[bank];
        b_high_inc[bank] <= HIGH_W'(a_inc[bank][INC_W-1:LOW_W]);
      end
    end
  end

  // accumulate, high half: the beat ahead is now in the write stage
  logic [BANKS-1:0][SUM_W-1:0] b_sum;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      logic [HIGH_W-1:0] high_old;
      high_old = b_high_prev[bank] ? w_data[bank][SUM_W-1:LOW_W] : b_high_old[bank];
      b_sum[bank] = {
        high_old + b_high_inc[bank] + HIGH_W'(b_low[bank][LOW_W]), b_low[bank][LOW_W-1:0]
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      w_valid <= 1'b0;
      w_en <= '0;
      w2_en <= '0;
    end else begin
      w_valid <= b_valid;
      w_en <= b_en;
      w2_en <= w_en;
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid) begin
      w_stream <= b_stream;
      w_set <= b_set;
      w_group_slots <= b_group_slots;
      w_addr <= b_addr;
      w_data <= b_sum;
    end
    w2_addr <= w_addr;
    w2_data <= w_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      sum_written <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (w_en[bank]) begin
          sum_written[w_addr[BANK_AW-1]][{w_addr[ROW_AW-1:0], LANE_IDX_W'(bank)}] <= 1'b1;
        end
      end
      if (start) begin
        sum_written[start_set] <= '0;
      end
    end
  end

  // reciprocal stream: slots 0 to group_slots - 1, once the last sum of the group is written
  logic stream_active;
  logic [SLOT_W-1:0] stream_last_slot;
  logic stream_port_free;
  logic stream_read_valid;
  logic [SLOT_W-1:0] stream_read_slot;
  logic stream_read_written;
  logic [LANE_IDX_W-1:0] stream_read_bank;
  logic [$clog2(STREAM_DEPTH+1)-1:0] stream_count;
  logic stream_out_valid;
  logic [STREAM_W-1:0] stream_out;
  logic [SUM_W-1:0] stream_sum;

  /* verilator lint_off UNUSEDSIGNAL */
  // reads are issued only with room in the queue
  logic stream_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  assign stream_port_free = !r_en[stream_slot[LANE_IDX_W-1:0]];
  assign stream_issue = stream_active && stream_port_free &&
      (32'(stream_count) + 32'(stream_read_valid) < STREAM_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stream_active <= 1'b0;
      stream_slot   <= '0;
    end else if (w_valid && w_stream) begin
      stream_active <= 1'b1;
      stream_slot   <= '0;
    end else if (stream_issue) begin
      stream_active <= (stream_slot != stream_last_slot);
      stream_slot   <= stream_slot + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (w_valid && w_stream) begin
      stream_set <= w_set;
      stream_last_slot <= SLOT_W'(w_group_slots - 1'b1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stream_read_valid <= 1'b0;
    end else begin
      stream_read_valid <= stream_issue;
    end
  end

  always_ff @(posedge clk) begin
    if (stream_issue) begin
      stream_read_slot <= stream_slot;
      stream_read_bank <= stream_slot[LANE_IDX_W-1:0];
      stream_read_written <= sum_written[stream_set][stream_slot];
    end
  end

  assign stream_sum = stream_read_written ? store_rdata[stream_read_bank] : '0;

  gw_fifo #(
      .WIDTH(STREAM_W),
      .DEPTH(STREAM_DEPTH)
  ) u_stream_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(stream_read_valid),
      .in_ready(stream_in_ready),
      .in_data({stream_set, stream_read_slot, stream_read_slot == stream_last_slot, stream_sum}),
      .out_valid(stream_out_valid),
      .out_ready(recip.sum_ready),
      .out_data(stream_out),
      .count(stream_count)
  );

  assign recip.sum_valid = stream_out_valid;
  assign recip.sum_set = stream_out[STREAM_W-1];
  assign recip.sum_slot = stream_out[STREAM_W-2-:SLOT_W];
  assign recip.sum_last = stream_out[SUM_W];
  assign recip.sum = stream_out[SUM_W-1:0];

endmodule
