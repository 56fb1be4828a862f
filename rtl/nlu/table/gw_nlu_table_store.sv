module gw_nlu_table_store
  import gw_pkg::*;
  import gw_nlu_pkg::*;
(
    input logic clk,

    gw_nlu_twrite_if.store twrite,

    input logic lookup_valid,
    input logic [TSET_W-1:0] lookup_tset,
    input logic [NLU_LANES-1:0][TABLE_IDX_W-1:0] lookup_index,
    output logic [NLU_LANES-1:0][ENTRY_W-1:0] lookup_entry
);

  localparam int DEPTH = TABLE_SETS * TABLE_ENTRIES;

  // one copy per lane, every set in each
  for (genvar lane = 0; lane < NLU_LANES; lane++) begin : g_lane
    gw_ram_rf #(
        .DEPTH(DEPTH),
        .WIDTH(ENTRY_W)
    ) u_copy (
        .clk(clk),
        .re(lookup_valid),
        .raddr({lookup_tset, lookup_index[lane]}),
        .rdata(lookup_entry[lane]),
        .we(twrite.valid),
        .waddr({twrite.tset, twrite.index}),
        .wdata(twrite.entry)
    );
  end

endmodule
