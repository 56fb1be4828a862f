module gw_csr_fv
  import gw_pkg::*;
#(
    parameter int PICK_W = 512
) (
    input logic clk,
    input logic rst_n,
    input logic [PICK_W-1:0] pick_in
);

  localparam logic [APB_ADDR_W-1:0] REG_REC_POP = 12'h098;

  typedef desc_t fv_desc_t;

  // record causes of the abstract sequencer
  function automatic cause_e pick_cause(input logic [2:0] code);
    return (code == 3'd7) ? CAUSE_OK : cause_e'(code);
  endfunction

  gw_apb_if apb ();
  gw_desc_if desc ();
  logic irq_done;
  logic irq_error;

  gw_csr dut (
      .clk(clk),
      .rst_n(rst_n),
      .apb(apb),
      .desc(desc),
      .irq_done(irq_done),
      .irq_error(irq_error)
  );

  `include "gw_csr_fv_env.svh"

`ifdef GW_FV_REACH
  // two layers pushed, handed over, completed and popped in order
  logic reach;

  assign reach = (pop_ptr == PTR_W'(2));
`endif

  `include "gw_csr_fv_props.svh"

endmodule
