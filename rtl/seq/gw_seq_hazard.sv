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
    output logic [PLANS-1:0] chain_on,
    output logic [PLANS-1:0][PLAN_W-1:0] chain_plan,

    // reads per client (act, weight, param)
    input logic [2:0] client_end,
    input logic [2:0][PLAN_W-1:0] client_end_plan,
    input logic [2:0][COUNT_W-1:0] client_issued,
    input logic [2:0] client_req_end
);

  localparam int CLIENTS = 3;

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
  logic [PLAN_W-1:0] hazard_index;
  logic [LAYER_W-1:0] chain_age;

  // reads received
  logic [CLIENTS-1:0][COUNT_W-1:0] received;
  logic [PLANS-1:0][CLIENTS-1:0][COUNT_W-1:0] snapshot;
  logic [PLANS-1:0][CLIENTS-1:0] ended;
  logic [PLANS-1:0] reads_done;

  // one layer in flight compared per cycle
  always_ff @(posedge clk) begin
    if (!rst_n || !check) begin
      hazard_index <= '0;
    end else begin
      hazard_index <= hazard_index + 1'b1;
    end
  end

  assign check_last = check && (hazard_index == PLAN_W'(PLANS - 1));

  // ranges and plans of the layers in flight
  always_ff @(posedge clk) begin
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

  // allocation, hazard masks and chains
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      alloc <= '0;
      planned <= '0;
      read_wait <= '0;
      write_done_wait <= '0;
      write_read_wait <= '0;
      chain_on <= '0;
      chain_plan <= '0;
      chain_age <= '0;
    end else begin
      if (alloc_valid) begin
        alloc[alloc_plan] <= 1'b1;
        read_wait[alloc_plan] <= '0;
        write_done_wait[alloc_plan] <= '0;
        write_read_wait[alloc_plan] <= '0;
        chain_on[alloc_plan] <= 1'b0;
        chain_age <= '1;
      end

      if (check && alloc[hazard_index] && hazard_index != plan_index) begin
        logic read_overlap;
        logic side_overlap;
        logic exact;
        logic [LAYER_W-1:0] age;
        read_overlap = cand.in_base <= out_hi[hazard_index]
            && plans[hazard_index].out_base <= cand_in_hi;
        side_overlap = (cand.wgt_base <= out_hi[hazard_index]
            && plans[hazard_index].out_base <= cand_wgt_hi)
            || (cand.param_base <= out_hi[hazard_index]
            && plans[hazard_index].out_base <= cand_param_hi);
        exact = cand.in_base == plans[hazard_index].out_base
            && cand.in_row_pitch == plans[hazard_index].out_row_pitch
            && cand.in_ch_pitch == plans[hazard_index].out_ch_pitch
            && cand.in_width == plans[hazard_index].out_width
            && cand.in_height == out_height[hazard_index]
            && cand.in_channels == out_channels[hazard_index];
        age = cand.layer - plans[hazard_index].layer;
        if (side_overlap || (read_overlap && !exact)) begin
          read_wait[plan_index][hazard_index] <= 1'b1;
        end else if (read_overlap && age < chain_age) begin
          chain_on[plan_index] <= 1'b1;
          chain_plan[plan_index] <= hazard_index;
          chain_age <= age;
        end
        if (cand.out_base <= out_hi[hazard_index] && plans[hazard_index].out_base <= cand_out_hi) begin
          write_done_wait[plan_index][hazard_index] <= 1'b1;
        end
        if ((cand.out_base <= in_hi[hazard_index] && in_lo[hazard_index] <= cand_out_hi)
            || (cand.out_base <= wgt_hi[hazard_index]
            && plans[hazard_index].wgt_base <= cand_out_hi)
            || (cand.out_base <= param_hi[hazard_index]
            && plans[hazard_index].param_base <= cand_out_hi)) begin
          write_read_wait[plan_index][hazard_index] <= 1'b1;
        end
      end

      if (publish) begin
        planned[plan_index] <= 1'b1;
      end

      // a released plan stops blocking the younger ones
      if (release_valid) begin
        alloc[release_plan]   <= 1'b0;
        planned[release_plan] <= 1'b0;
        for (int i = 0; i < PLANS; i++) begin
          read_wait[i][release_plan] <= 1'b0;
          write_done_wait[i][release_plan] <= 1'b0;
          write_read_wait[i][release_plan] <= 1'b0;
          if (chain_plan[i] == release_plan) begin
            chain_on[i] <= 1'b0;
          end
        end
      end
    end
  end

  // read data received per layer
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      received <= '0;
      ended <= '0;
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
      reads_done[i] = &ended[i];
      for (int c = 0; c < CLIENTS; c++) begin
        reads_done[i] &= count_ge(received[c], snapshot[i][c]);
      end
      read_go[i] = planned[i] && ((read_wait[i] & alloc) == '0);
      write_go[i] = ((write_done_wait[i] & alloc) == '0)
          && ((write_read_wait[i] & alloc & ~reads_done) == '0);
    end
  end

endmodule
