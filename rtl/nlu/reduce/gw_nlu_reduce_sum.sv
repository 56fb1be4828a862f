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
  logic read_valid;
  info_t read_info;
  logic [BANKS-1:0] read_en;
  logic [BANK_AW-1:0] read_addr;
  logic [BANKS-1:0][INC_W-1:0] read_inc;

  assign read_valid = tree_valid[TREE_LEVELS];
  assign read_info  = tree_info[TREE_LEVELS];
  assign read_addr  = {read_info.set, read_info.slot[SLOT_W-1:LANE_IDX_W]};

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (read_info.per_lane) begin
        read_en[bank]  = read_valid && read_info.lane_valid[bank];
        read_inc[bank] = tree_value[TREE_LEVELS][bank];
      end else begin
        read_en[bank]  = read_valid && (read_info.slot[LANE_IDX_W-1:0] == LANE_IDX_W'(bank));
        read_inc[bank] = tree_value[TREE_LEVELS][0];
      end
    end
  end

  // sum store, shared by the accumulation and the reciprocal stream
  logic [VSLOT_SETS-1:0][VSLOTS-1:0] sum_written;
  logic [BANKS-1:0] store_re;
  logic [BANKS-1:0][BANK_AW-1:0] store_raddr;
  logic [BANKS-1:0][SUM_W-1:0] store_rdata;
  logic [BANKS-1:0] write_en;
  logic [BANK_AW-1:0] write_addr;
  logic [BANKS-1:0][SUM_W-1:0] write_data;
  logic stream_issue;
  logic [SLOT_W-1:0] stream_slot;
  logic stream_set;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      store_re[bank] = read_en[bank] ||
          (stream_issue && (stream_slot[LANE_IDX_W-1:0] == LANE_IDX_W'(bank)));
      store_raddr[bank] = read_en[bank] ? read_addr : {stream_set, stream_slot[SLOT_W-1:LANE_IDX_W]};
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
        .we(write_en[bank]),
        .waddr(write_addr),
        .wdata(write_data[bank])
    );
  end

  // accumulate, low half: the sum add is split so that each half closes its loop in one cycle
  logic low_valid;
  logic low_stream;
  logic low_set;
  logic [SLOT_W:0] low_group_slots;
  logic [BANKS-1:0] low_en;
  logic [BANK_AW-1:0] low_addr;
  logic [BANKS-1:0][INC_W-1:0] low_inc;
  logic [BANKS-1:0] low_written;
  logic high_valid;
  logic high_stream;
  logic high_set;
  logic [SLOT_W:0] high_group_slots;
  logic [BANKS-1:0] high_en;
  logic [BANK_AW-1:0] high_addr;
  logic [BANKS-1:0][LOW_W:0] high_low_sum;
  logic [BANKS-1:0][HIGH_W-1:0] high_old_word;
  logic [BANKS-1:0] high_from_write;
  logic [BANKS-1:0][HIGH_W-1:0] high_inc;
  logic write_valid;
  logic write_stream;
  logic write_set;
  logic [SLOT_W:0] write_group_slots;
  logic [BANKS-1:0] written_en;
  logic [BANK_AW-1:0] written_addr;
  logic [BANKS-1:0][SUM_W-1:0] written_data;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      low_valid <= 1'b0;
      low_en <= '0;
    end else begin
      low_valid <= read_valid;
      low_en <= read_en;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      low_stream <= read_info.stream;
      low_set <= read_info.set;
      low_group_slots <= read_info.group_slots;
      low_addr <= read_addr;
      low_inc <= read_inc;
      for (int bank = 0; bank < BANKS; bank++) begin
        low_written[bank] <= sum_written[read_info.set][{
          read_info.slot[SLOT_W-1:LANE_IDX_W], LANE_IDX_W'(bank)
        }];
      end
    end
  end

  // the read misses the writes of the three beats ahead, so their results are forwarded
  logic [BANKS-1:0][LOW_W-1:0] low_old;
  logic [BANKS-1:0][HIGH_W-1:0] low_high_old;
  logic [BANKS-1:0] low_hit_ahead;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      logic [SUM_W-1:0] visible;
      if (write_en[bank] && (write_addr == low_addr)) begin
        visible = write_data[bank];
      end else if (written_en[bank] && (written_addr == low_addr)) begin
        visible = written_data[bank];
      end else if (low_written[bank]) begin
        visible = store_rdata[bank];
      end else begin
        visible = '0;
      end
      low_hit_ahead[bank] = high_en[bank] && (high_addr == low_addr);
      low_old[bank] = low_hit_ahead[bank] ? high_low_sum[bank][LOW_W-1:0] : visible[LOW_W-1:0];
      low_high_old[bank] = visible[SUM_W-1:LOW_W];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      high_valid <= 1'b0;
      high_en <= '0;
    end else begin
      high_valid <= low_valid;
      high_en <= low_en;
    end
  end

  always_ff @(posedge clk) begin
    if (low_valid) begin
      high_stream <= low_stream;
      high_set <= low_set;
      high_group_slots <= low_group_slots;
      high_addr <= low_addr;
      for (int bank = 0; bank < BANKS; bank++) begin
        high_low_sum[bank] <= {1'b0, low_old[bank]} + {1'b0, low_inc[bank][LOW_W-1:0]};
        high_old_word[bank] <= low_high_old[bank];
        high_from_write[bank] <= low_hit_ahead[bank];
        high_inc[bank] <= HIGH_W'(low_inc[bank][INC_W-1:LOW_W]);
      end
    end
  end

  // accumulate, high half: the beat ahead is now in the write stage
  logic [BANKS-1:0][SUM_W-1:0] high_sum;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      logic [HIGH_W-1:0] high_old;
      high_old = high_from_write[bank] ? write_data[bank][SUM_W-1:LOW_W] : high_old_word[bank];
      high_sum[bank] = {
        high_old + high_inc[bank] + HIGH_W'(high_low_sum[bank][LOW_W]),
        high_low_sum[bank][LOW_W-1:0]
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_valid <= 1'b0;
      write_en <= '0;
      written_en <= '0;
    end else begin
      write_valid <= high_valid;
      write_en <= high_en;
      written_en <= write_en;
    end
  end

  always_ff @(posedge clk) begin
    if (high_valid) begin
      write_stream <= high_stream;
      write_set <= high_set;
      write_group_slots <= high_group_slots;
      write_addr <= high_addr;
      write_data <= high_sum;
    end
    written_addr <= write_addr;
    written_data <= write_data;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      sum_written <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (write_en[bank]) begin
          sum_written[write_addr[BANK_AW-1]][{write_addr[ROW_AW-1:0], LANE_IDX_W'(bank)}] <= 1'b1;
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

  assign stream_port_free = !read_en[stream_slot[LANE_IDX_W-1:0]];
  assign stream_issue = stream_active && stream_port_free &&
      (32'(stream_count) + 32'(stream_read_valid) < STREAM_DEPTH);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      stream_active <= 1'b0;
      stream_slot   <= '0;
    end else if (write_valid && write_stream) begin
      stream_active <= 1'b1;
      stream_slot   <= '0;
    end else if (stream_issue) begin
      stream_active <= (stream_slot != stream_last_slot);
      stream_slot   <= stream_slot + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid && write_stream) begin
      stream_set <= write_set;
      stream_last_slot <= SLOT_W'(write_group_slots - 1'b1);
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
