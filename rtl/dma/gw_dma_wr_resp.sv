module gw_dma_wr_resp
  import gw_pkg::*;
  import gw_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [QUEUE_DEPTH-1:0] squash,

    input logic burst_valid,
    output logic burst_ready,
    input wr_burst_t burst,

    input logic beat_valid,
    output logic beat_ready,
    input wr_beat_t beat,

    output logic aw_valid,
    input logic aw_ready,
    output logic [ADDR_W-1:0] aw_addr,
    output logic [AXI_LEN_W-1:0] aw_len,

    output logic w_valid,
    input logic w_ready,
    output logic [AXI_DATA_W-1:0] w_data,
    output logic [AXI_STRB_W-1:0] w_strb,
    output logic w_last,

    input logic b_valid,
    output logic b_ready,
    input logic [1:0] b_resp,

    output logic err_valid,
    input logic err_ready,
    output dma_err_t err,

    output logic done,
    output logic done_err,
    output logic busy
);

  localparam int QUEUE_COUNT_W = $clog2(WR_QUEUE_DEPTH + 1);

  logic [WR_OUT_W-1:0] outstanding;

  // burst decision, in burst order
  // an accepted request is already whole in the output buffer, so AW goes out as soon as the
  // burst is formed and its W beats follow from the buffer
  logic squashed;
  logic drop;
  logic issue;
  logic decide;
  logic aw_free;
  logic slot_free;
  logic b_take;
  logic resp_in_ready;
  logic plan_in_ready;
  logic plan_in_valid;
  wr_resp_t resp_in;

  assign squashed = squash[burst.layer];
  assign aw_free = !aw_valid || aw_ready;
  assign slot_free = (outstanding < WR_OUT_W'(WR_OUTSTANDING)) || b_take;
  assign drop = burst_valid && resp_in_ready && (burst.marker || squashed && plan_in_ready);
  assign issue = burst_valid && !burst.marker && !squashed && aw_free
      && slot_free && resp_in_ready && plan_in_ready;
  assign decide = drop || issue;
  assign burst_ready = decide;
  assign plan_in_valid = decide && !burst.marker;

  always_comb begin
    resp_in = '0;
    resp_in.layer = burst.layer;
    resp_in.addr = burst.addr;
    resp_in.req_last = burst.req_last;
    resp_in.issued = issue;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid <= 1'b0;
      aw_addr  <= '0;
      aw_len   <= '0;
    end else if (issue) begin
      aw_valid <= 1'b1;
      aw_addr  <= {burst.addr, LANE_W'(0)};
      aw_len   <= burst.len;
    end else if (aw_ready) begin
      aw_valid <= 1'b0;
    end
  end

  // W in AW order, dropped bursts discarded
  logic plan_valid;
  logic plan_drop;
  logic plan_ready;
  logic [QUEUE_COUNT_W-1:0] plan_count;
  logic w_free;
  logic load;
  logic discard;

  gw_fifo #(
      .WIDTH(1),
      .DEPTH(WR_QUEUE_DEPTH)
  ) u_plan_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(plan_in_valid),
      .in_ready(plan_in_ready),
      .in_data(drop),
      .out_valid(plan_valid),
      .out_ready(plan_ready),
      .out_data(plan_drop),
      .count(plan_count)
  );

  // W does not wait for AWREADY. The decision that raises AWVALID also pushes the plan entry, so
  // no beat comes before its AWVALID. The next burst is decided only as this AW is taken, which
  // keeps W at most one burst ahead.
  assign w_free = !w_valid || w_ready;
  assign discard = plan_valid && plan_drop && beat_valid;
  assign load = plan_valid && !plan_drop && beat_valid && w_free;
  assign beat_ready = discard || load;
  assign plan_ready = (discard || load) && beat.last;

  // strobes are cleared at load so that a held beat never changes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_valid <= 1'b0;
      w_strb  <= '0;
      w_last  <= 1'b0;
    end else if (load) begin
      w_valid <= 1'b1;
      w_strb  <= squash[beat.layer] ? '0 : beat.strb;
      w_last  <= beat.last;
    end else if (w_ready) begin
      w_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      w_data <= beat.data;
    end
  end

  // responses, in burst order
  logic resp_valid;
  logic resp_ready;
  wr_resp_t resp;
  logic [QUEUE_COUNT_W-1:0] resp_count;
  logic skip;
  logic bad;
  logic req_err;

  gw_fifo #(
      .WIDTH($bits(wr_resp_t)),
      .DEPTH(WR_QUEUE_DEPTH)
  ) u_resp_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(decide),
      .in_ready(resp_in_ready),
      .in_data(resp_in),
      .out_valid(resp_valid),
      .out_ready(resp_ready),
      .out_data(resp),
      .count(resp_count)
  );

  assign b_ready = rst_n && resp_valid && resp.issued && err_ready;
  assign b_take = b_valid && b_ready;
  assign skip = resp_valid && !resp.issued;
  assign resp_ready = b_take || skip;
  assign bad = b_take && b_resp[1];

  assign err_valid = bad;
  always_comb begin
    err = '0;
    err.layer = resp.layer;
    err.resp = axi_resp_e'(b_resp);
    err.addr = {resp.addr, LANE_W'(0)};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + WR_OUT_W'(issue) - WR_OUT_W'(b_take);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_err <= 1'b0;
      done <= 1'b0;
      done_err <= 1'b0;
    end else begin
      done <= resp_ready && resp.req_last;
      done_err <= resp_ready && resp.req_last && (req_err || bad);
      if (resp_ready) begin
        req_err <= resp.req_last ? 1'b0 : (req_err || bad);
      end
    end
  end

  assign busy = burst_valid || aw_valid || (outstanding != '0)
      || (plan_count != '0) || w_valid || (resp_count != '0) || done;

endmodule
