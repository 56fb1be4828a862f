module gw_post_params
  import gw_pkg::*;
  import gw_post_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    gw_fill_if.sink fill,

    output group_t [PSLOTS-1:0] groups,

    output logic pslot_loaded,
    output logic [LANES-1:0] pslot_bad,
    output logic [LAYER_W-1:0] pslot_layer
);

  logic ready_q;
  logic take;
  logic [PSLOT_W-1:0] slot;
  logic [GROUP_AW-1:0] word;
  logic [RECORDS_PER_WORD-1:0] word_bad;
  logic [LANES-1:0] bad_q;
  logic [LANES-1:0] bad_next;

  /* verilator lint_off UNUSEDSIGNAL */
  // groups arrive whole and in order, and a bad burst is reported by gw_dma to gw_seq
  logic unused_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fill.ready = ready_q;
  assign take = fill.valid && ready_q;
  assign slot = fill.addr[GROUP_AW+:PSLOT_W];
  assign word = fill.addr[GROUP_AW-1:0];
  assign unused_fill = ^{fill.addr[STORE_AW-1:GROUP_AW+PSLOT_W], fill.line_end, fill.err};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // record checks
  for (genvar r = 0; r < RECORDS_PER_WORD; r++) begin : g_check
    assign word_bad[r] = !param_legal(param_t'(fill.data[r*PARAM_W+:PARAM_W]));
  end

  always_comb begin
    bad_next = bad_q;
    for (int w = 0; w < PARAM_GROUP_WORDS; w++) begin
      if (word == GROUP_AW'(w)) begin
        bad_next[w*RECORDS_PER_WORD+:RECORDS_PER_WORD] = word_bad;
      end
    end
  end

  // every word rewrites its own bad bits, so a group that was cut short leaves nothing behind
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      bad_q <= '0;
    end else if (take) begin
      bad_q <= bad_next;
    end
  end

  // slot store
  for (genvar p = 0; p < PSLOTS; p++) begin : g_slot
    for (genvar w = 0; w < PARAM_GROUP_WORDS; w++) begin : g_word
      always_ff @(posedge clk) begin
        if (take && (slot == PSLOT_W'(p)) && (word == GROUP_AW'(w))) begin
          for (int r = 0; r < RECORDS_PER_WORD; r++) begin
            groups[p][w*RECORDS_PER_WORD+r] <= to_rec(param_t'(fill.data[r*PARAM_W+:PARAM_W]));
          end
        end
      end
    end
  end

  // load report
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      pslot_loaded <= 1'b0;
      pslot_bad    <= '0;
      pslot_layer  <= '0;
    end else begin
      pslot_loaded <= take && fill.req_end;
      if (take && fill.req_end) begin
        pslot_bad   <= bad_next;
        pslot_layer <= fill.layer;
      end
    end
  end

endmodule
