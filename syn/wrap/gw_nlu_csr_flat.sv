module gw_nlu_csr_flat
  import gw_pkg::*;
  import gw_nlu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // APB4 completer
    input logic [APB_ADDR_W-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    input logic [2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr,
    // descriptors and records
    output logic desc_valid,
    input logic desc_ready,
    output nlu_desc_t desc,
    input logic done_valid,
    input nlu_done_t done,
    output logic abort_req,
    input logic draining,
    input logic idle,
    output logic [STAT_W-1:0] cycle,
    // interrupts
    output logic irq_done,
    output logic irq_error
);

  gw_apb_if apb ();
  gw_nlu_desc_if desc_bus ();

  // APB
  assign apb.paddr = paddr;
  assign apb.psel = psel;
  assign apb.penable = penable;
  assign apb.pwrite = pwrite;
  assign apb.pwdata = pwdata;
  assign apb.pstrb = pstrb;
  assign apb.pprot = pprot;
  assign prdata = apb.prdata;
  assign pready = apb.pready;
  assign pslverr = apb.pslverr;

  // descriptor bus
  assign desc_valid = desc_bus.desc_valid;
  assign desc_bus.desc_ready = desc_ready;
  assign desc = desc_bus.desc;
  assign desc_bus.done_valid = done_valid;
  assign desc_bus.done = done;
  assign abort_req = desc_bus.abort_req;
  assign desc_bus.draining = draining;
  assign desc_bus.idle = idle;
  assign cycle = desc_bus.cycle;

  gw_nlu_csr u_csr (
      .clk(clk),
      .rst_n(rst_n),
      .apb(apb.completer),
      .desc(desc_bus.csr),
      .irq_done(irq_done),
      .irq_error(irq_error)
  );

endmodule
