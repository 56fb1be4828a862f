module gw_dma_wr_queue_flat
  import gw_dma_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // beats from the packer
    input logic in_valid,
    output logic in_ready,
    input wr_beat_t in_data,
    // beats to the W channel
    output logic out_valid,
    input logic out_ready,
    output wr_beat_t out_data,
    output logic [$clog2(WR_DATA_DEPTH+1)-1:0] count
);

  gw_fifo #(
      .WIDTH($bits(wr_beat_t)),
      .DEPTH(WR_DATA_DEPTH)
  ) u_data_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data),
      .count(count)
  );

endmodule
