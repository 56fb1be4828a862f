module gw_seq_hazard
  import gw_pkg::*;
  import gw_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // layer being planned
    input logic alloc_valid,
    input logic [PLAN_W-1:0] alloc_plan,
    input logic [PLAN_W-1:0] plan_index,
    input logic publish,
    input logic record,
    input plan_t plan,
    /* verilator lint_off UNUSEDSIGNAL */
    input desc_t cand,  // ranges and shapes only
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [ADDR_W-1:0] cand_in_hi,
    input logic [ADDR_W-1:0] cand_wgt_hi,
    input logic [ADDR_W-1:0] cand_param_hi,
    input logic [ADDR_W-1:0] cand_out_hi,
    input logic check,
    output logic check_last,

    // layers in flight
    output plan_t [PLANS-1:0] plans,
    output logic [PLANS-1:0] alloc,
    output logic [PLANS-1:0] planned,
    input logic release_valid,
    input logic [PLAN_W-1:0] release_plan,

    // hazards
    output logic [PLANS-1:0] read_go,
    output logic [PLANS-1:0] write_go,
    output slice_t [PLANS-1:0][PLANS-1:0] slices,

    // reads per client (act, weight, param)
    input logic [CLIENTS-1:0] client_end,
    input logic [CLIENTS-1:0][PLAN_W-1:0] client_end_plan,
    input logic [CLIENTS-1:0][COUNT_W-1:0] client_issued,
    input logic [CLIENTS-1:0] client_req_end
);

  localparam int QUOTIENT_W = CH_W;
  localparam int PRODUCT_W = ADDR_W + CH_W;
  localparam int STEP_W = $clog2(QUOTIENT_W + 3);
  localparam int STEP_DECIDE = QUOTIENT_W + 1;
  localparam int STEP_LAST = QUOTIENT_W + 2;

  // ranges of the layers in flight
  logic [PLANS-1:0][ADDR_W-1:0] in_lo;
  logic [PLANS-1:0][ADDR_W-1:0] in_hi;
  logic [PLANS-1:0][ADDR_W-1:0] wgt_hi;
  logic [PLANS-1:0][ADDR_W-1:0] param_hi;
  logic [PLANS-1:0][ADDR_W-1:0] out_hi;
  logic [PLANS-1:0][MAP_W-1:0] out_height;
  logic [PLANS-1:0][CH_W-1:0] out_channels;

  // hazard masks
  logic [PLANS-1:0][PLANS-1:0] read_wait;
  logic [PLANS-1:0][PLANS-1:0] write_done_wait;
  logic [PLANS-1:0][PLANS-1:0] write_read_wait;

  // compare of the candidate with one older layer
  logic [PLAN_W-1:0] hazard_index;
  logic [STEP_W-1:0] step;
  // only the output fields of the older layer are compared
  /* verilator lint_off UNUSEDSIGNAL */
  plan_t older;
  /* verilator lint_on UNUSEDSIGNAL */
  logic compare;
  logic read_overlap;
  logic side_overlap;
  logic same_shape;
  logic match_start;
  logic compare_done;
  logic released;

  // channel offset and layout test of a matched shape
  logic negative;
  logic gone;
  logic [ADDR_W-1:0] remainder;
  logic [PRODUCT_W-1:0] divisor;
  logic [QUOTIENT_W-1:0] quotient;
  logic [CH_W-1:0] chan_bits;
  logic [CH_W-1:0] row_bits;
  logic [PRODUCT_W-1:0] chan_product;
  logic [PRODUCT_W-1:0] row_product;
  logic [PRODUCT_W-1:0] out_span;
  logic [PRODUCT_W-1:0] joint_span;
  logic [ADDR_W-1:0] output_length;
  logic [ADDR_W-1:0] joint_top;
  logic [ADDR_W-1:0] joint_length;
  logic match_ok;
  slice_t match_slice;

  // reads received
  logic [CLIENTS-1:0][COUNT_W-1:0] received;
  logic [PLANS-1:0][CLIENTS-1:0][COUNT_W-1:0] snapshot;
  logic [PLANS-1:0][CLIENTS-1:0] ended;
  logic [PLANS-1:0] reads_done;
  logic [PLANS-1:0] reads_done_now;

  assign older = plans[hazard_index];
  assign compare = check && step == '0 && alloc[hazard_index] && hazard_index != plan_index;
  assign released = release_valid && release_plan == hazard_index;

  always_comb begin
    read_overlap = cand.in_base <= out_hi[hazard_index] && older.out_base <= cand_in_hi;
    side_overlap = (cand.wgt_base <= out_hi[hazard_index] && older.out_base <= cand_wgt_hi)
        || (cand.param_base <= out_hi[hazard_index] && older.out_base <= cand_param_hi);
    same_shape = cand.in_row_pitch == older.out_row_pitch
        && cand.in_ch_pitch == older.out_ch_pitch
        && cand.in_width == older.out_width
        && cand.in_height == out_height[hazard_index];
  end

  // closed spans of the older output and of the tensor joining it to the input
  assign output_length = out_hi[hazard_index] - older.out_base;
  assign joint_top = (cand_in_hi > out_hi[hazard_index]) ? cand_in_hi : out_hi[hazard_index];
  assign joint_length = joint_top - (negative ? cand.in_base : older.out_base);

  assign match_start = compare && read_overlap && same_shape && !side_overlap;
  assign compare_done = (step == '0) ? !match_start : (step == STEP_W'(STEP_LAST));
  assign check_last = check && hazard_index == PLAN_W'(PLANS - 1) && compare_done;

  // one older layer at a time, a matched shape for STEP_LAST more cycles
  always_ff @(posedge clk) begin
    if (!rst_n || !check) begin
      hazard_index <= '0;
      step <= '0;
    end else if (compare_done) begin
      hazard_index <= hazard_index + 1'b1;
      step <= '0;
    end else begin
      step <= step + 1'b1;
    end
  end

  // the base difference divided by the channel pitch, and the two layout products
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      negative <= 1'b0;
      remainder <= '0;
      divisor <= '0;
      quotient <= '0;
      chan_bits <= '0;
      row_bits <= '0;
      chan_product <= '0;
      row_product <= '0;
      out_span <= '0;
      joint_span <= '0;
    end else if (match_start) begin
      negative <= cand.in_base < older.out_base;
      remainder <= (cand.in_base < older.out_base) ? older.out_base - cand.in_base :
          cand.in_base - older.out_base;
      divisor <= PRODUCT_W'(cand.in_ch_pitch) << (QUOTIENT_W - 1);
      quotient <= '0;
      chan_bits <= out_channels[hazard_index];
      row_bits <= CH_W'(cand.in_height);
      chan_product <= '0;
      row_product <= '0;
    end else if (step != '0 && step < STEP_W'(STEP_DECIDE)) begin
      // a zero pitch leaves the remainder, so only equal bases can match
      if (cand.in_ch_pitch != '0 && PRODUCT_W'(remainder) >= divisor) begin
        remainder <= remainder - ADDR_W'(divisor);
        quotient  <= {quotient[QUOTIENT_W-2:0], 1'b1};
      end else begin
        quotient <= {quotient[QUOTIENT_W-2:0], 1'b0};
      end
      divisor <= divisor >> 1;
      // verilog_format: off
      chan_product <= (chan_product << 1)
          + (chan_bits[CH_W-1] ? PRODUCT_W'(cand.in_ch_pitch) : '0);
      chan_bits <= chan_bits << 1;
      row_product <= (row_product << 1)
          + (row_bits[CH_W-1] ? PRODUCT_W'(cand.in_row_pitch) : '0);
      // verilog_format: on
      row_bits <= row_bits << 1;
      out_span <= PRODUCT_W'(output_length) + 1'b1;
      joint_span <= PRODUCT_W'(joint_length) + 1'b1;
    end
  end

  // channel offset k: input channel c is output channel c + k of the older layer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      match_ok <= 1'b0;
      match_slice <= '0;
    end else if (step == STEP_W'(STEP_DECIDE)) begin
      logic aligned;
      logic contained;
      logic planar;
      logic interleaved;
      logic [CH_W:0] produced;
      aligned = quotient[GROUP_SHIFT-1:0] == '0 && !quotient[QUOTIENT_W-1];
      produced = {1'b0, out_channels[hazard_index]};
      contained = !negative && {1'b0, quotient} + {1'b0, cand.in_channels} <= produced;
      planar = cand.in_row_pitch >= ADDR_W'(cand.in_width) && out_span <= chan_product;
      interleaved = cand.in_ch_pitch >= ADDR_W'(cand.in_width) && joint_span <= row_product;
      match_ok <= remainder == '0 && aligned && (contained || planar || interleaved);
      match_slice.on <= 1'b1;
      match_slice.lo <= negative ? quotient : '0;
      if (negative) begin
        match_slice.hi <= (produced + {1'b0, quotient} < {1'b0, cand.in_channels}) ?
            CH_W'(produced + {1'b0, quotient}) : cand.in_channels;
      end else if (produced > {1'b0, quotient}) begin
        match_slice.hi <= (produced - {1'b0, quotient} < {1'b0, cand.in_channels}) ?
            CH_W'(produced - {1'b0, quotient}) : cand.in_channels;
      end else begin
        match_slice.hi <= '0;
      end
      match_slice.offset <= negative ? -OFFSET_W'(quotient[QUOTIENT_W-2:GROUP_SHIFT]) :
          OFFSET_W'(quotient[QUOTIENT_W-2:GROUP_SHIFT]);
    end
  end

  // ranges and plans of the layers in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      plans <= '0;
      in_lo <= '0;
      in_hi <= '0;
      wgt_hi <= '0;
      param_hi <= '0;
      out_hi <= '0;
      out_height <= '0;
      out_channels <= '0;
    end else begin
      if (publish) begin
        plans[plan_index] <= plan;
      end
      if (record) begin
        in_lo[plan_index] <= cand.in_base;
        in_hi[plan_index] <= cand_in_hi;
        wgt_hi[plan_index] <= cand_wgt_hi;
        param_hi[plan_index] <= cand_param_hi;
        out_hi[plan_index] <= cand_out_hi;
        out_height[plan_index] <= cand.out_height;
        out_channels[plan_index] <= cand.out_channels;
      end
    end
  end

  // allocation, hazard masks and slices
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      alloc <= '0;
      planned <= '0;
      read_wait <= '0;
      write_done_wait <= '0;
      write_read_wait <= '0;
      slices <= '0;
      gone <= 1'b0;
    end else begin
      if (alloc_valid) begin
        alloc[alloc_plan] <= 1'b1;
        read_wait[alloc_plan] <= '0;
        write_done_wait[alloc_plan] <= '0;
        write_read_wait[alloc_plan] <= '0;
        slices[alloc_plan] <= '0;
      end

      if (compare) begin
        if (side_overlap || (read_overlap && !same_shape)) begin
          read_wait[plan_index][hazard_index] <= 1'b1;
        end
        if (cand.out_base <= out_hi[hazard_index] && older.out_base <= cand_out_hi) begin
          write_done_wait[plan_index][hazard_index] <= 1'b1;
        end
        if ((cand.out_base <= in_hi[hazard_index] && in_lo[hazard_index] <= cand_out_hi)
            || (cand.out_base <= wgt_hi[hazard_index] && older.wgt_base <= cand_out_hi)
            || (cand.out_base <= param_hi[hazard_index] && older.param_base <= cand_out_hi)) begin
          write_read_wait[plan_index][hazard_index] <= 1'b1;
        end
      end

      // an older layer released during its compare may already hold a younger layer
      gone <= released || (!match_start && gone);
      if (step == STEP_W'(STEP_LAST) && !gone) begin
        if (!match_ok) begin
          read_wait[plan_index][hazard_index] <= 1'b1;
        end else if (match_slice.lo < match_slice.hi) begin
          slices[plan_index][hazard_index] <= match_slice;
        end
      end

      if (publish) begin
        planned[plan_index] <= 1'b1;
      end

      // a released plan stops blocking the younger ones
      if (release_valid) begin
        alloc[release_plan]   <= 1'b0;
        planned[release_plan] <= 1'b0;
        slices[release_plan]  <= '0;
        for (int i = 0; i < PLANS; i++) begin
          read_wait[i][release_plan] <= 1'b0;
          write_done_wait[i][release_plan] <= 1'b0;
          write_read_wait[i][release_plan] <= 1'b0;
          slices[i][release_plan] <= '0;
        end
      end
    end
  end

  // read data received per layer
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      received <= '0;
      ended <= '0;
      snapshot <= '0;
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (client_req_end[c]) begin
          received[c] <= received[c] + 1'b1;
        end
        if (client_end[c]) begin
          ended[client_end_plan[c]][c] <= 1'b1;
          snapshot[client_end_plan[c]][c] <= client_issued[c];
        end
      end
      if (alloc_valid) begin
        ended[alloc_plan] <= '0;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < PLANS; i++) begin
      reads_done_now[i] = &ended[i];
      for (int c = 0; c < CLIENTS; c++) begin
        reads_done_now[i] &= count_ge(received[c], snapshot[i][c]);
      end
    end
  end

  // registered for timing, which makes a write that waits on reads go one cycle later, and
  // cleared at allocation so that a reused slot never carries the old layer's flag
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      reads_done <= '0;
    end else begin
      reads_done <= reads_done_now;
      if (alloc_valid) begin
        reads_done[alloc_plan] <= 1'b0;
      end
    end
  end

  always_comb begin
    for (int i = 0; i < PLANS; i++) begin
      read_go[i] = planned[i] && ((read_wait[i] & alloc) == '0);
      write_go[i] = ((write_done_wait[i] & alloc) == '0)
          && ((write_read_wait[i] & alloc & ~reads_done) == '0);
    end
  end

endmodule
