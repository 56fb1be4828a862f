module gw_csr_apb_chk
  import gw_pkg::*;
  import gw_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_DATA_W/8-1:0] pstrb,
    input logic pready,
    input logic pslverr,
    input logic push_accept
);

  localparam int PUSH_WAIT_MAX = 64;
  localparam int WAIT_W = 8;

  logic is_push;
  logic [WAIT_W-1:0] wait_count;

  assign is_push = pwrite && (paddr[APB_ADDR_W-1:2] == REG_PUSH[APB_ADDR_W-1:2]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_count <= '0;
    end else if (psel && penable && !pready) begin
      wait_count <= wait_count + 1'b1;
    end else begin
      wait_count <= '0;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // no transfer completes in reset
  assert property (@(posedge clk) !rst_n |-> !pready);

  // APB completer
  assert property (pready |-> psel && penable);
  assert property (pslverr |-> pready);
  assert property (pslverr |-> is_push);
  assert property (psel && !penable && !is_push |=> pready);
  assert property (32'(wait_count) <= PUSH_WAIT_MAX);

  // APB requester
  assert property (psel && !penable |=> psel && penable);
  assert property (psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  // a push is accepted in its access phase and completes OKAY in the next cycle
  assert property (push_accept |-> psel && penable && is_push && !pready);
  assert property (push_accept |=> pready && !pslverr);

endmodule

bind gw_csr_apb gw_csr_apb_chk u_gw_csr_apb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .paddr(apb.paddr),
    .psel(apb.psel),
    .penable(apb.penable),
    .pwrite(apb.pwrite),
    .pwdata(apb.pwdata),
    .pstrb(apb.pstrb),
    .pready(apb.pready),
    .pslverr(apb.pslverr),
    .push_accept(push_accept)
);
