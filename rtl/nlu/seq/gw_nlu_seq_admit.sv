module gw_nlu_seq_admit
  import gw_pkg::*;
  import gw_nlu_pkg::*;
  import gw_nlu_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // descriptor queue
    input logic desc_valid,
    output logic desc_ready,
    input nlu_desc_t desc,

    // completion tracker
    input logic pop_enable,
    input logic take,
    output logic pop,
    output logic pop_cancel,
    output logic [LAYER_W-1:0] pop_layer,
    output logic [LAYER_W-1:0] next_layer,
    output logic busy,
    input logic release_valid,
    input logic [NLU_PLAN_W-1:0] release_plan,

    // held descriptors
    output logic alloc_valid,
    output logic [NLU_PLAN_W-1:0] alloc_plan,
    output logic [NLU_PLANS-1:0] alloc,
    output logic [NLU_PLANS-1:0] planned,
    output nlu_desc_t [NLU_PLANS-1:0] descs,

    // hazards against older descriptors
    input  logic [NLU_PLANS-1:0] complete,
    output logic [NLU_PLANS-1:0] read_go,
    output logic [NLU_PLANS-1:0] write_go
);

  logic handshake;
  logic compare;
  logic [NLU_PLAN_W-1:0] compare_plan;
  logic [NLU_PLANS-1:0][NLU_PLANS-1:0] read_wait;
  logic [NLU_PLANS-1:0][NLU_PLANS-1:0] write_wait;
  logic [NLU_PLANS-1:0] read_meet;
  logic [NLU_PLANS-1:0] write_meet;
  logic [NLU_PLANS-1:0] release_mask;

  assign desc_ready = take || (pop_enable && !compare && !alloc[next_layer[NLU_PLAN_W-1:0]]);
  assign handshake = desc_valid && desc_ready;
  assign pop = handshake;
  assign pop_cancel = take;
  assign pop_layer = desc.layer;
  assign alloc_valid = handshake && !take;
  assign alloc_plan = desc.layer[NLU_PLAN_W-1:0];
  assign busy = compare;
  assign release_mask = release_valid ? (NLU_PLANS'(1) << release_plan) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_layer <= '0;
    end else if (handshake) begin
      next_layer <= desc.layer + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      descs[alloc_plan] <= desc;
    end
  end

  // the new descriptor against every older one still held
  always_comb begin
    for (int q = 0; q < NLU_PLANS; q++) begin
      read_meet[q] = ranges_meet(
        descs[q].out_base,
        descs[q].out_last,
        descs[compare_plan].in_base,
        descs[compare_plan].in_last
      );
      write_meet[q] = ranges_meet(
        descs[q].out_base,
        descs[q].out_last,
        descs[compare_plan].out_base,
        descs[compare_plan].out_last
      ) || ranges_meet(
        descs[q].in_base,
        descs[q].in_last,
        descs[compare_plan].out_base,
        descs[compare_plan].out_last
      );
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      alloc <= '0;
      planned <= '0;
      compare <= 1'b0;
      compare_plan <= '0;
      read_wait <= '0;
      write_wait <= '0;
    end else begin
      if (alloc_valid) begin
        alloc[alloc_plan] <= 1'b1;
        planned[alloc_plan] <= 1'b0;
        compare <= 1'b1;
        compare_plan <= alloc_plan;
      end

      if (compare) begin
        compare <= 1'b0;
        planned[compare_plan] <= 1'b1;
        for (int q = 0; q < NLU_PLANS; q++) begin
          if (q != 32'(compare_plan)) begin
            read_wait[compare_plan][q]  <= read_meet[q] && alloc[q] && !release_mask[q];
            write_wait[compare_plan][q] <= write_meet[q] && alloc[q] && !release_mask[q];
          end else begin
            read_wait[compare_plan][q]  <= 1'b0;
            write_wait[compare_plan][q] <= 1'b0;
          end
        end
      end

      // a released descriptor stops blocking, and its entry may come back as a younger one
      if (release_valid) begin
        alloc[release_plan]   <= 1'b0;
        planned[release_plan] <= 1'b0;
        for (int i = 0; i < NLU_PLANS; i++) begin
          if (!(compare && compare_plan == NLU_PLAN_W'(i))) begin
            read_wait[i][release_plan]  <= 1'b0;
            write_wait[i][release_plan] <= 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < NLU_PLANS; i++) begin
      read_go[i]  = planned[i] && ((read_wait[i] & alloc & ~complete) == '0);
      write_go[i] = planned[i] && ((write_wait[i] & alloc & ~complete) == '0);
    end
  end

endmodule
