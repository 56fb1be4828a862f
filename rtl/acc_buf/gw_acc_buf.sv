module gw_acc_buf
  import gw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    gw_lane_if.sink lane,
    gw_acc_if.source acc
);

  localparam int PAIRS = ACC_PIXELS / 2;
  localparam int PAIR_AW = PIX_W - 1;
  localparam int PAIR_W = 2 * LANES * ACC_W;

  typedef logic [LANES-1:0][ACC_W-1:0] pixel_t;
  typedef pixel_t [1:0] pair_t;

  // input tail detection
  logic in_wrap;
  logic [PIX_W-1:0] last_pixel;
  logic in_tail;
  logic in_read;
  logic [PIX_W-1:0] prev_pixel_q;
  logic [PIX_W-1:0] band_last_q;

  // stage registers
  logic a_valid;
  beat_tag_t a_tag;
  pixel_t a_sum;
  logic a_read;
  logic a_tail;

  logic b_valid;
  beat_tag_t b_tag;
  pixel_t b_sum;
  logic b_read;
  logic b_tail;

  logic c_valid;
  beat_tag_t c_tag;
  pixel_t c_sum;
  logic c_tail;
  logic c_sel_result;
  logic c_sel_build;
  pixel_t c_prior;
  pixel_t c_result;

  logic d_valid;
  beat_tag_t d_tag;
  pixel_t d_result;
  logic d_stores;
  logic d_pair_done;
  logic d_flush;

  // pair building
  logic build_valid;
  logic [PIX_W-1:0] build_pixel;
  pixel_t build_even;
  logic build_valid_next;
  logic [PIX_W-1:0] build_pixel_next;
  pixel_t tail_q;

  // one-pair write buffer
  logic pend_valid;
  logic pend_dirty;
  logic [PAIR_AW-1:0] pend_addr;
  pair_t pend_data;
  logic pend_load;
  logic [PAIR_AW-1:0] pend_next_addr;
  pair_t pend_next_data;

  // stored pair under modification
  pair_t stored_q;
  logic [PAIR_AW-1:0] stored_addr;
  logic [PAIR_AW-1:0] b_addr;

  // ram port
  logic ram_en;
  logic ram_we;
  logic rd_en;
  logic wr_en;
  logic [PAIR_AW-1:0] ram_addr;
  logic [PAIR_W-1:0] ram_rdata;

  // tail of an odd pass
  assign in_wrap = !lane.tag.first_pass && (lane.tag.pixel == '0);
  assign last_pixel = in_wrap ? prev_pixel_q : band_last_q;
  assign in_tail = !lane.tag.first_pass && (lane.tag.pixel == last_pixel) && !last_pixel[0];
  assign in_read = !lane.tag.first_pass && !lane.tag.pixel[0] && !in_tail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prev_pixel_q <= '0;
      band_last_q  <= '0;
    end else if (lane.valid) begin
      prev_pixel_q <= lane.tag.pixel;
      if (in_wrap) begin
        band_last_q <= prev_pixel_q;
      end
    end
  end

  // stage a: issue read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      a_tag   <= '0;
      a_read  <= 1'b0;
      a_tail  <= 1'b0;
    end else begin
      a_valid <= lane.valid;
      a_tag   <= lane.tag;
      a_read  <= lane.valid && in_read;
      a_tail  <= lane.valid && in_tail;
    end
  end

  always_ff @(posedge clk) begin
    a_sum <= lane.sum;
  end

  // port arbitration
  assign rd_en = a_read;
  assign wr_en = pend_dirty && !rd_en;
  assign ram_en = rd_en || wr_en;
  assign ram_we = wr_en;
  assign ram_addr = rd_en ? a_tag.pixel[PIX_W-1:1] : pend_addr;

  gw_ram_sp #(
      .DEPTH(PAIRS),
      .WIDTH(PAIR_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(pend_data),
      .rdata(ram_rdata)
  );

  // stage b: read data returns
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
      b_tag   <= '0;
      b_read  <= 1'b0;
      b_tail  <= 1'b0;
    end else begin
      b_valid <= a_valid;
      b_tag   <= a_tag;
      b_read  <= a_read;
      b_tail  <= a_tail;
    end
  end

  always_ff @(posedge clk) begin
    b_sum <= a_sum;
  end

  assign b_addr = b_tag.pixel[PIX_W-1:1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stored_addr <= '0;
    end else if (b_read) begin
      stored_addr <= b_addr;
    end
  end

  // a pair written after the read was issued is newer than the read data, so take it from the
  // write buffer and keep following the buffer until the pair is used
  always_ff @(posedge clk) begin
    if (b_read) begin
      if (pend_load && (pend_next_addr == b_addr)) begin
        stored_q <= pend_next_data;
      end else if (pend_valid && (pend_addr == b_addr)) begin
        stored_q <= pend_data;
      end else begin
        stored_q <= pair_t'(ram_rdata);
      end
    end else if (pend_load && (pend_next_addr == stored_addr)) begin
      stored_q <= pend_next_data;
    end
  end

  // bypass select for stage c
  always_comb begin
    build_valid_next = build_valid;
    build_pixel_next = build_pixel;
    if (d_stores && !d_tag.pixel[0]) begin
      build_valid_next = 1'b1;
      build_pixel_next = d_tag.pixel;
    end else if (d_valid) begin
      build_valid_next = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_valid      <= 1'b0;
      c_tag        <= '0;
      c_tail       <= 1'b0;
      c_sel_result <= 1'b0;
      c_sel_build  <= 1'b0;
    end else begin
      c_valid      <= b_valid;
      c_tag        <= b_tag;
      c_tail       <= b_tail;
      c_sel_result <= c_valid && !c_tag.last_pass && (c_tag.pixel == b_tag.pixel);
      c_sel_build  <= build_valid_next && (build_pixel_next == b_tag.pixel);
    end
  end

  always_ff @(posedge clk) begin
    c_sum <= b_sum;
  end

  // stage c: accumulate
  always_comb begin
    if (c_sel_result) begin
      c_prior = d_result;
    end else if (c_sel_build) begin
      c_prior = build_even;
    end else if (c_tail) begin
      c_prior = tail_q;
    end else begin
      c_prior = stored_q[c_tag.pixel[0]];
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane
    assign c_result[l] = c_tag.first_pass ? c_sum[l] : c_sum[l] + c_prior[l];
  end

  // stage d: result
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
      d_tag   <= '0;
    end else begin
      d_valid <= c_valid;
      d_tag   <= c_tag;
    end
  end

  always_ff @(posedge clk) begin
    d_result <= c_result;
  end

  assign acc.valid = d_valid && d_tag.last_pass;
  assign acc.acc = d_result;
  assign acc.tag = d_tag;

  // pair building
  assign d_stores = d_valid && !d_tag.last_pass;
  assign d_pair_done = d_stores && d_tag.pixel[0];
  assign d_flush = d_valid && build_valid && !d_pair_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      build_valid <= 1'b0;
      build_pixel <= '0;
    end else begin
      build_valid <= build_valid_next;
      build_pixel <= build_pixel_next;
    end
  end

  // an unpaired even pixel is the last of an odd pass and stays in the tail register, because
  // its ram read and write would need one port slot more than the pass has
  always_ff @(posedge clk) begin
    if (d_stores && !d_tag.pixel[0]) begin
      build_even <= d_result;
    end
    if (d_flush) begin
      tail_q <= build_even;
    end
  end

  // write buffer
  assign pend_load = d_pair_done;
  assign pend_next_addr = d_tag.pixel[PIX_W-1:1];
  assign pend_next_data = {d_result, build_even};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_valid <= 1'b0;
      pend_dirty <= 1'b0;
      pend_addr  <= '0;
    end else if (pend_load) begin
      pend_valid <= 1'b1;
      pend_dirty <= 1'b1;
      pend_addr  <= pend_next_addr;
    end else if (wr_en) begin
      pend_dirty <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pend_load) begin
      pend_data <= pend_next_data;
    end
  end

endmodule
