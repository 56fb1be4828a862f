module gw_nlu_seq_progress
  import gw_pkg::*;
  import gw_nlu_pkg::*;
  import gw_nlu_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [LAYER_W-1:0] next_layer,
    input logic [QUEUE_DEPTH-1:0] squash,

    // held descriptors
    input logic alloc_valid,
    input logic [NLU_PLAN_W-1:0] alloc_plan,
    input logic [NLU_PLANS-1:0] alloc,
    input nlu_desc_t [NLU_PLANS-1:0] descs,

    // table fills
    output logic fill_valid,
    input logic fill_ready,
    output nlu_table_req_t fill_req,
    input logic fill_done,
    output logic [NLU_PLANS-1:0] filled,
    output logic fill_idle,

    // commands from the walker
    input logic issue_fire,
    input pending_t issue_entry,
    output logic issue_room,
    input logic walk_done,
    input logic [NLU_PLAN_W-1:0] walk_done_plan,

    // retirements from the datapath
    input logic retire_valid,
    input logic [LAYER_W-1:0] retire_layer,
    input logic [SAT_COUNT_W-1:0] retire_saturated,
    output logic retire_take,
    output pending_t retire_entry,

    // write acknowledgements
    input logic write_done,
    input logic [NLU_PLAN_W-1:0] write_done_plan,

    // completion
    output logic [NLU_PLANS-1:0] complete,
    output logic layer_complete,
    output logic [NLU_PLAN_W-1:0] layer_complete_plan,
    output logic [NLU_PLANS-1:0][STAT_W-1:0] saturated
);

  logic retire_head_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RETIRE_COUNT_W-1:0] retire_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NLU_PLANS-1:0][RETIRE_COUNT_W-1:0] cmds_open;
  logic [NLU_PLANS-1:0][WRITE_COUNT_W-1:0] writes_open;
  logic [NLU_PLANS-1:0] walked;
  logic [NLU_PLANS-1:0] retired;
  logic [NLU_PLANS-1:0] finished;

  // commands in retirement order
  assign retire_take = retire_valid && !squash[retire_layer] && retire_head_valid;

  gw_fifo #(
      .WIDTH($bits(pending_t)),
      .DEPTH(RETIRE_DEPTH)
  ) u_retire_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(issue_fire),
      .in_ready(issue_room),
      .in_data(issue_entry),
      .out_valid(retire_head_valid),
      .out_ready(retire_take),
      .out_data(retire_entry),
      .count(retire_count)
  );

  // open commands and writes of each descriptor
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      cmds_open <= '0;
      writes_open <= '0;
      walked <= '0;
    end else begin
      for (int p = 0; p < NLU_PLANS; p++) begin
        logic add_cmd;
        logic sub_cmd;
        logic add_write;
        logic sub_write;
        add_cmd   = issue_fire && issue_entry.plan == NLU_PLAN_W'(p);
        sub_cmd   = retire_take && retire_entry.plan == NLU_PLAN_W'(p);
        add_write = add_cmd && issue_entry.has_write;
        sub_write = write_done && write_done_plan == NLU_PLAN_W'(p);
        if (alloc_valid && alloc_plan == NLU_PLAN_W'(p)) begin
          cmds_open[p] <= '0;
          writes_open[p] <= '0;
          walked[p] <= 1'b0;
        end else begin
          if (add_cmd && !sub_cmd) begin
            cmds_open[p] <= cmds_open[p] + 1'b1;
          end else if (sub_cmd && !add_cmd) begin
            cmds_open[p] <= cmds_open[p] - 1'b1;
          end
          if (add_write && !sub_write) begin
            writes_open[p] <= writes_open[p] + 1'b1;
          end else if (sub_write && !add_write) begin
            writes_open[p] <= writes_open[p] - 1'b1;
          end
          if (walk_done && walk_done_plan == NLU_PLAN_W'(p)) begin
            walked[p] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NLU_PLANS; p++) begin
      retired[p]  = walked[p] && (cmds_open[p] == '0);
      finished[p] = alloc[p] && retired[p] && (writes_open[p] == '0);
    end
  end

  // one completion pulse per descriptor, the lowest entry first
  logic pick_valid;
  logic [NLU_PLAN_W-1:0] pick_plan;

  always_comb begin
    pick_valid = 1'b0;
    pick_plan  = '0;
    for (int p = NLU_PLANS - 1; p >= 0; p--) begin
      if (finished[p] && !complete[p]) begin
        pick_valid = 1'b1;
        pick_plan  = NLU_PLAN_W'(p);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      complete <= '0;
      layer_complete <= 1'b0;
      layer_complete_plan <= '0;
    end else begin
      layer_complete <= pick_valid;
      layer_complete_plan <= pick_plan;
      if (pick_valid) begin
        complete[pick_plan] <= 1'b1;
      end
      if (alloc_valid) begin
        complete[alloc_plan] <= 1'b0;
      end
    end
  end

  // saturated outputs, summed from the retirements
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      saturated <= '0;
    end else begin
      for (int p = 0; p < NLU_PLANS; p++) begin
        if (alloc_valid && alloc_plan == NLU_PLAN_W'(p)) begin
          saturated[p] <= '0;
        end else if (retire_take && retire_entry.plan == NLU_PLAN_W'(p)) begin
          saturated[p] <= saturated[p] + STAT_W'(retire_saturated);
        end
      end
    end
  end

  // table fills in push order, into the set named by the low bits of the layer
  logic [LAYER_W-1:0] fill_layer;
  logic [NLU_PLAN_W-1:0] fill_plan;
  logic [TSET_W-1:0] fill_set;
  logic fill_start;
  logic fill_take;

  // The set of layer n was last read by layer n - 4, which held the same plan entry and left it
  // only after every command had retired. The entry check therefore also frees the set.
  assign fill_plan = fill_layer[NLU_PLAN_W-1:0];
  assign fill_set = fill_layer[TSET_W-1:0];
  assign fill_start = !fill_valid && alloc[fill_plan] && descs[fill_plan].layer == fill_layer
      && !squash[fill_layer];
  assign fill_take = fill_valid && fill_ready;

  // fills accepted and not yet written, so that a drain ends with the tables at rest
  logic [1:0] fills_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fills_open <= '0;
    end else if (fill_take && !fill_done) begin
      fills_open <= fills_open + 1'b1;
    end else if (fill_done && !fill_take && fills_open != '0) begin
      fills_open <= fills_open - 1'b1;
    end
  end

  assign fill_idle = !fill_valid && (fills_open == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_layer <= '0;
      fill_valid <= 1'b0;
      fill_req <= '0;
      filled <= '0;
    end else if (flush) begin
      fill_layer <= next_layer;
      fill_valid <= 1'b0;
      fill_req <= '0;
      filled <= '0;
    end else begin
      if (fill_start) begin
        fill_valid <= 1'b1;
        fill_req.func <= descs[fill_plan].func;
        fill_req.out16 <= descs[fill_plan].out16;
        fill_req.q <= descs[fill_plan].q;
        fill_req.zx <= descs[fill_plan].zx;
        fill_req.zy <= descs[fill_plan].zy;
        fill_req.m <= descs[fill_plan].m;
        fill_req.k <= descs[fill_plan].k;
        fill_req.tset <= fill_set;
      end

      if (alloc_valid) begin
        filled[alloc_plan] <= 1'b0;
      end

      if (fill_take) begin
        fill_valid <= 1'b0;
        fill_layer <= fill_layer + 1'b1;
        filled[fill_plan] <= 1'b1;
      end
    end
  end

endmodule
