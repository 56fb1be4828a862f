module gw_csr_queue
  import gw_pkg::*;
  import gw_csr_pkg::*;
#(
    parameter int DESC_W   = 1,
    parameter int RECORD_W = 1
) (
    input logic clk,
    input logic rst_n,

    // push commit
    input logic push_commit,
    input logic [CHECK_W-1:0] check_code,
    input logic blocked,
    input logic [DESC_W-1:0] push_desc,
    input logic [TAG_W-1:0] push_tag,
    output logic push_accept,
    output logic push_malformed,
    output logic [LAYER_W-1:0] next_layer,
    output logic [CHECK_W-1:0] err_check,
    output logic full,

    // descriptors to the sequencer
    output logic desc_valid,
    input logic desc_ready,
    output logic [DESC_W-1:0] desc,

    // completion records
    input logic done_valid,
    input logic [RECORD_W-1:0] record_in,
    input logic record_pop,
    output logic [TAG_W-1:0] pending_tag,
    output logic [COUNT_W-1:0] pending_count,
    output logic record_valid,
    output logic [RECORD_W-1:0] head,
    output logic [COUNT_W-1:0] record_count
);

  logic [CHECK_W-1:0] push_code;
  logic [COUNT_W-1:0] slots_used;
  logic desc_in_ready;
  logic [COUNT_W-1:0] desc_count;
  logic pending_in_ready;
  logic pending_valid;
  logic record_in_ready;

  // queue flags seen only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  /* verilator lint_on UNUSEDSIGNAL */

  // slot and error state are sampled in the commit cycle, so no record can slip in between
  assign slots_used = pending_count + record_count;
  assign full = (slots_used == COUNT_W'(QUEUE_DEPTH));

  always_comb begin
    if (blocked) begin
      push_code = CHECK_BLOCKED;
    end else if (full) begin
      push_code = CHECK_NO_SLOT;
    end else begin
      push_code = check_code;
    end
  end

  assign push_accept = push_commit && (push_code == CHECK_PASS);
  assign push_malformed = push_commit && (push_code >= CHECK_MALFORMED_MIN);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_layer <= '0;
      err_check  <= CHECK_PASS;
    end else if (push_commit) begin
      if (push_code == CHECK_PASS) begin
        next_layer <= next_layer + 1'b1;
      end else begin
        err_check <= push_code;
      end
    end
  end

  // descriptor queue
  gw_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_desc_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(push_accept),
      .in_ready(desc_in_ready),
      .in_data(push_desc),
      .out_valid(desc_valid),
      .out_ready(desc_ready),
      .out_data(desc),
      .count(desc_count)
  );

  // tags of accepted pushes awaiting their records
  gw_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_pending_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(push_accept),
      .in_ready(pending_in_ready),
      .in_data(push_tag),
      .out_valid(pending_valid),
      .out_ready(done_valid),
      .out_data(pending_tag),
      .count(pending_count)
  );

  // completion records
  gw_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_record_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(done_valid),
      .in_ready(record_in_ready),
      .in_data(record_in),
      .out_valid(record_valid),
      .out_ready(record_pop),
      .out_data(head),
      .count(record_count)
  );

  assign unused = ^{desc_in_ready, desc_count, pending_in_ready, pending_valid, record_in_ready};

endmodule
