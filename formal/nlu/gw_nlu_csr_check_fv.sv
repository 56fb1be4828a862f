// harness with the free choices
`ifndef GW_FV_TOP
`define GW_FV_TOP gw_nlu_csr_fv
`endif

module gw_nlu_csr_check
  import gw_pkg::*;
  import gw_nlu_pkg::*;
#(
    parameter int CHECK_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic start,

    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ADDR_W-1:0] in_base,
    input logic [ADDR_W-1:0] out_base,
    input logic [ADDR_W-1:0] in_row_pitch,
    input logic [ADDR_W-1:0] in_ch_pitch,
    input logic [ADDR_W-1:0] out_row_pitch,
    input logic [ADDR_W-1:0] out_ch_pitch,
    input logic [APB_DATA_W-1:0] shape,
    input logic [APB_DATA_W-1:0] channels,
    input logic [APB_DATA_W-1:0] func,
    input logic [APB_DATA_W-1:0] scale,
    input logic [APB_DATA_W-1:0] out_zero,
    input logic [APB_DATA_W-1:0] tag,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic done,
    output logic [CHECK_W-1:0] code,
    output nlu_desc_t staged
);

  // The push checks are replaced by a free choice of delay, verdict and tag, taken from the
  // harness, so that the queue proofs cover every outcome of the real checker.
  logic busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy   <= 1'b0;
      done   <= 1'b0;
      code   <= '0;
      staged <= '0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy <= 1'b1;
      end else if (busy && `GW_FV_TOP.check_done) begin
        busy <= 1'b0;
        done <= 1'b1;
        code <= CHECK_W'(`GW_FV_TOP.check_code);
        staged <= '0;
        staged.tag <= `GW_FV_TOP.check_tag;
      end
    end
  end

endmodule
