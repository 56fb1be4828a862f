module gw_nlu_reduce_sum
  import gw_pkg::*;
  import gw_nlu_pkg::*;
  import gw_nlu_reduce_pkg::*;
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

  localparam int STREAM_DEPTH = 4;
  localparam int STREAM_W = 1 + SLOT_W + 1 + SUM_W;

  // lane adder tree
  sum_info_t in_info;
  logic read_valid;
  sum_info_t read_info;
  logic [NLU_LANES-1:0][INC_W-1:0] read_value;

  assign in_info.per_lane = in_per_lane;
  assign in_info.lane_valid = in_lane_valid;
  assign in_info.set = in_set;
  assign in_info.slot = in_slot;
  assign in_info.stream = in_stream;
  assign in_info.group_slots = in_group_slots;

  gw_nlu_reduce_tree u_tree (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(in_valid),
      .in_info(in_info),
      .in_entry(in_entry),
      .out_valid(read_valid),
      .out_info(read_info),
      .out_value(read_value)
  );

  // read stage: one slot per lane, or the row slot in its own bank
  logic [BANKS-1:0] read_en;
  logic [BANK_AW-1:0] read_addr;
  logic [BANKS-1:0][INC_W-1:0] read_inc;

  assign read_addr = {read_info.set, read_info.slot[SLOT_W-1:LANE_IDX_W]};

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (read_info.per_lane) begin
        read_en[bank]  = read_valid && read_info.lane_valid[bank];
        read_inc[bank] = read_value[bank];
      end else begin
        read_en[bank]  = read_valid && (read_info.slot[LANE_IDX_W-1:0] == LANE_IDX_W'(bank));
        read_inc[bank] = read_value[0];
      end
    end
  end

  // beat fields through the read-modify-write
  logic low_valid;
  logic low_stream;
  logic low_set;
  logic [SLOT_W:0] low_group_slots;
  logic [BANK_AW-1:0] low_addr;
  logic high_valid;
  logic high_stream;
  logic high_set;
  logic [SLOT_W:0] high_group_slots;
  logic [BANK_AW-1:0] high_addr;
  logic write_valid;
  logic write_stream;
  logic write_set;
  logic [SLOT_W:0] write_group_slots;
  logic [BANK_AW-1:0] write_addr;
  logic [BANK_AW-1:0] written_addr;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      low_valid   <= 1'b0;
      high_valid  <= 1'b0;
      write_valid <= 1'b0;
    end else begin
      low_valid   <= read_valid;
      high_valid  <= low_valid;
      write_valid <= high_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      low_stream <= read_info.stream;
      low_set <= read_info.set;
      low_group_slots <= read_info.group_slots;
      low_addr <= read_addr;
    end
    if (low_valid) begin
      high_stream <= low_stream;
      high_set <= low_set;
      high_group_slots <= low_group_slots;
      high_addr <= low_addr;
    end
    if (high_valid) begin
      write_stream <= high_stream;
      write_set <= high_set;
      write_group_slots <= high_group_slots;
      write_addr <= high_addr;
    end
    written_addr <= write_addr;
  end

  // sum stores, one per bank
  logic stream_issue;
  logic [SLOT_W-1:0] stream_slot;
  logic stream_set;
  logic [BANKS-1:0] stream_written;
  logic [BANKS-1:0][SUM_W-1:0] store_rdata;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    gw_nlu_reduce_sum_bank u_bank (
        .clk(clk),
        .rst_n(rst_n),
        .flush(flush),
        .start(start),
        .start_set(start_set),
        .read_valid(read_valid),
        .read_en(read_en[bank]),
        .read_addr(read_addr),
        .read_inc(read_inc[bank]),
        .stream_re(stream_issue && (stream_slot[LANE_IDX_W-1:0] == LANE_IDX_W'(bank))),
        .stream_addr({stream_set, stream_slot[SLOT_W-1:LANE_IDX_W]}),
        .stream_written(stream_written[bank]),
        .rdata(store_rdata[bank]),
        .low_valid(low_valid),
        .high_valid(high_valid),
        .ahead_hit(high_addr == low_addr),
        .write_hit(write_addr == low_addr),
        .written_hit(written_addr == low_addr),
        .write_addr(write_addr)
    );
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
    if (!rst_n) begin
      stream_set <= 1'b0;
      stream_last_slot <= '0;
    end else if (write_valid && write_stream) begin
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
      stream_read_written <= stream_written[stream_slot[LANE_IDX_W-1:0]];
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
