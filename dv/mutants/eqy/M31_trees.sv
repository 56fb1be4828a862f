module gw_pe_trees_eqy
  import gw_pkg::*;
#(
    parameter int WIDTH = 23
) (
    input logic [144:0][WIDTH-1:0] first_in,
    output logic [6:0][WIDTH-1:0] first_out,
    input logic [6:0][WIDTH-1:0] second_in,
    output logic [1:0][WIDTH-1:0] second_out
);

  gw_pe_csa_tree #(
      .WIDTH(WIDTH),
      .IN_ROWS(145),
      .OUT_ROWS(7)
  ) u_first (
      .in_rows(first_in),
      .out_rows(first_out)
  );

  gw_pe_csa_tree #(
      .WIDTH(WIDTH),
      .IN_ROWS(7),
      .OUT_ROWS(2)
  ) u_second (
      .in_rows(second_in),
      .out_rows(second_out)
  );

endmodule
