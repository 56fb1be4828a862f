module gw_ram_sp #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 256
) (
    input logic clk,
    input logic en,
    input logic we,
    input logic [$clog2(DEPTH)-1:0] addr,
    input logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  localparam int AW = $clog2(DEPTH);
  localparam int MACRO_DEPTH = (DEPTH % 256 == 0) ? 256 : 64;
  localparam int MACRO_WIDTH = 256;
  localparam int MACRO_AW = $clog2(MACRO_DEPTH);

`ifdef GW_ASAP7_MACROS
  localparam bit USE_MACRO = (DEPTH * WIDTH > 4096) && (DEPTH % MACRO_DEPTH == 0)
      && (WIDTH % MACRO_WIDTH == 0);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    localparam int ROWS = DEPTH / MACRO_DEPTH;
    localparam int COLS = WIDTH / MACRO_WIDTH;
    localparam int SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [ROWS-1:0][WIDTH-1:0] row_data;
    logic [SEL_W-1:0] sel_q;

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_en;
      if (ROWS > 1) begin : g_dec
        assign row_en = en && (addr[AW-1:MACRO_AW] == r[AW-MACRO_AW-1:0]);
      end else begin : g_one
        assign row_en = en;
      end

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (MACRO_DEPTH == 256) begin : g_256
          fakeram7_256x256 u_macro (
              .clk(clk),
              .ce_in(row_en),
              .we_in(we),
              .addr_in(addr[MACRO_AW-1:0]),
              .wd_in(wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_64
          fakeram7_64x256 u_macro (
              .clk(clk),
              .ce_in(row_en),
              .we_in(we),
              .addr_in(addr[MACRO_AW-1:0]),
              .wd_in(wdata[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out(row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // macro outputs hold until the next read
    if (ROWS > 1) begin : g_sel
      always_ff @(posedge clk) begin
        if (en && !we) begin
          sel_q <= addr[AW-1:MACRO_AW];
        end
      end
    end else begin : g_nosel
      assign sel_q = '0;
    end

    assign rdata = row_data[sel_q];
  end else begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
  end

endmodule
