module gw_csr_status_chk
  import gw_pkg::*;
  import gw_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic abort_req,
    input logic [COUNT_W-1:0] pending_count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // abort pulse, only while a push waits for its record
  assert property (abort_req |=> !abort_req);
  assert property (abort_req |-> $past(pending_count) != '0);

endmodule

bind gw_csr_status gw_csr_status_chk u_gw_csr_status_chk (
    .clk(clk),
    .rst_n(rst_n),
    .abort_req(abort_req),
    .pending_count(pending_count)
);
