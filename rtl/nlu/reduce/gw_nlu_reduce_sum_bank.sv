module gw_nlu_reduce_sum_bank
  import gw_pkg::*;
  import gw_nlu_pkg::*;
  import gw_nlu_reduce_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // group start, clears the flags of its set
    input logic start,
    input logic start_set,

    // accumulation read
    input logic read_valid,
    input logic read_en,
    input logic [BANK_AW-1:0] read_addr,
    input logic [INC_W-1:0] read_inc,

    // reciprocal stream read
    input logic stream_re,
    input logic [BANK_AW-1:0] stream_addr,
    output logic stream_written,
    output logic [SUM_W-1:0] rdata,

    // stages of the read-modify-write, with their address compares against the low stage
    input logic low_valid,
    input logic high_valid,
    input logic ahead_hit,
    input logic write_hit,
    input logic written_hit,
    input logic [BANK_AW-1:0] write_addr
);

  // sum store, shared by the accumulation and the reciprocal stream
  logic [VSLOT_SETS-1:0][BANK_ROWS-1:0] sum_written;
  logic store_re;
  logic [BANK_AW-1:0] store_raddr;
  logic write_en;
  logic [SUM_W-1:0] write_data;

  assign store_re = read_en || stream_re;
  assign store_raddr = read_en ? read_addr : stream_addr;

  gw_ram_rf #(
      .DEPTH(BANK_DEPTH),
      .WIDTH(SUM_W)
  ) u_sum (
      .clk(clk),
      .re(store_re),
      .raddr(store_raddr),
      .rdata(rdata),
      .we(write_en),
      .waddr(write_addr),
      .wdata(write_data)
  );

  assign stream_written = sum_written[stream_addr[BANK_AW-1]][stream_addr[ROW_AW-1:0]];

  // accumulate, low half
  logic low_en;
  logic [INC_W-1:0] low_inc;
  logic low_written;
  logic high_en;
  logic [SUM_LOW_W:0] high_low_sum;
  logic [SUM_HIGH_W-1:0] high_old_word;
  logic high_from_write;
  logic [SUM_HIGH_W-1:0] high_inc;
  logic written_en;
  logic [SUM_W-1:0] written_data;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      low_en <= 1'b0;
    end else begin
      low_en <= read_en;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      low_inc <= read_inc;
      low_written <= sum_written[read_addr[BANK_AW-1]][read_addr[ROW_AW-1:0]];
    end
  end

  // the read misses the writes of the three beats ahead, so their results are forwarded
  logic [SUM_W-1:0] low_visible;
  logic [SUM_LOW_W-1:0] low_old;
  logic [SUM_HIGH_W-1:0] low_high_old;
  logic low_hit_ahead;

  always_comb begin
    if (write_en && write_hit) begin
      low_visible = write_data;
    end else if (written_en && written_hit) begin
      low_visible = written_data;
    end else if (low_written) begin
      low_visible = rdata;
    end else begin
      low_visible = '0;
    end
  end

  assign low_hit_ahead = high_en && ahead_hit;
  assign low_old = low_hit_ahead ? high_low_sum[SUM_LOW_W-1:0] : low_visible[SUM_LOW_W-1:0];
  assign low_high_old = low_visible[SUM_W-1:SUM_LOW_W];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      high_en <= 1'b0;
    end else begin
      high_en <= low_en;
    end
  end

  always_ff @(posedge clk) begin
    if (low_valid) begin
      high_low_sum <= {1'b0, low_old} + {1'b0, low_inc[SUM_LOW_W-1:0]};
      high_old_word <= low_high_old;
      high_from_write <= low_hit_ahead;
      high_inc <= SUM_HIGH_W'(low_inc[INC_W-1:SUM_LOW_W]);
    end
  end

  // accumulate, high half: the beat ahead is now in the write stage
  logic [SUM_HIGH_W-1:0] high_old;
  logic [SUM_W-1:0] high_sum;

  assign high_old = high_from_write ? write_data[SUM_W-1:SUM_LOW_W] : high_old_word;
  assign high_sum = {
    high_old + high_inc + SUM_HIGH_W'(high_low_sum[SUM_LOW_W]), high_low_sum[SUM_LOW_W-1:0]
  };

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      write_en   <= 1'b0;
      written_en <= 1'b0;
    end else begin
      write_en   <= high_en;
      written_en <= write_en;
    end
  end

  always_ff @(posedge clk) begin
    if (high_valid) begin
      write_data <= high_sum;
    end
    written_data <= write_data;
  end

  // flags follow the store writes, and a group start clears its set
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      sum_written <= '0;
    end else begin
      if (write_en) begin
        sum_written[write_addr[BANK_AW-1]][write_addr[ROW_AW-1:0]] <= 1'b1;
      end
      if (start) begin
        sum_written[start_set] <= '0;
      end
    end
  end

endmodule
