module gw_ram_rf #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 64
) (
    input logic clk,

    input logic re,
    input logic [$clog2(DEPTH)-1:0] raddr,
    output logic [WIDTH-1:0] rdata,

    input logic we,
    input logic [$clog2(DEPTH)-1:0] waddr,
    input logic [WIDTH-1:0] wdata
);

  localparam int AW = $clog2(DEPTH);

  // macro areas in 0.001 um2, from the platform's liberty files
  localparam int AREA_128X64 = 275188;
  localparam int AREA_64X64 = 229324;
  localparam int AREA_32X46 = 82413;

  // smaller arrays stay in flops, where a macro would be mostly unused
  localparam int MACRO_MIN_BITS = 1024;

  function automatic int tiles(int macro_depth, int macro_width);
    return ((DEPTH + macro_depth - 1) / macro_depth) * ((WIDTH + macro_width - 1) / macro_width);
  endfunction

  // the macro shape that covers the array in the least area
  localparam int COST_128X64 = tiles(128, 64) * AREA_128X64;
  localparam int COST_64X64 = tiles(64, 64) * AREA_64X64;
  localparam int COST_32X46 = tiles(32, 46) * AREA_32X46;
  localparam bit PICK_128X64 = (COST_128X64 <= COST_64X64) && (COST_128X64 <= COST_32X46);
  localparam bit PICK_64X64 = !PICK_128X64 && (COST_64X64 <= COST_32X46);
  localparam int MACRO_DEPTH = PICK_128X64 ? 128 : PICK_64X64 ? 64 : 32;
  localparam int MACRO_WIDTH = (PICK_128X64 || PICK_64X64) ? 64 : 46;

`ifdef GW_ASAP7_MACROS
  localparam bit MACROS = 1'b1;
`else
  localparam bit MACROS = 1'b0;
`endif
  localparam bit USE_MACRO = MACROS && (DEPTH * WIDTH >= MACRO_MIN_BITS);

  if (USE_MACRO) begin : g_macro
    localparam int MACRO_AW = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int PAD_W = COLS * MACRO_WIDTH;
    localparam int SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [MACRO_AW-1:0] raddr_low;
    logic [MACRO_AW-1:0] waddr_low;
    logic [PAD_W-1:0] wdata_pad;
    logic [ROWS-1:0][PAD_W-1:0] row_data;
    logic [SEL_W-1:0] sel_q;

    // an array shallower than the macro leaves the top address bits at zero
    assign raddr_low = MACRO_AW'(raddr);
    assign waddr_low = MACRO_AW'(waddr);
    assign wdata_pad = PAD_W'(wdata);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic row_re;
      logic row_we;

      if (ROWS > 1) begin : g_dec
        assign row_re = re && (raddr[AW-1:MACRO_AW] == r[AW-MACRO_AW-1:0]);
        assign row_we = we && (waddr[AW-1:MACRO_AW] == r[AW-MACRO_AW-1:0]);
      end else begin : g_one
        assign row_re = re;
        assign row_we = we;
      end

      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (PICK_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk(clk),
              .ren_in(row_re),
              .raddr_in(raddr_low),
              .rdata_out(row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk(clk),
              .wen_in(row_we),
              .waddr_in(waddr_low),
              .wdata_in(wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in({MACRO_WIDTH{1'b1}})
          );
        end else if (PICK_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk(clk),
              .ren_in(row_re),
              .raddr_in(raddr_low),
              .rdata_out(row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk(clk),
              .wen_in(row_we),
              .waddr_in(waddr_low),
              .wdata_in(wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk(clk),
              .ren_in(row_re),
              .raddr_in(raddr_low),
              .rdata_out(row_data[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wclk(clk),
              .wen_in(row_we),
              .waddr_in(waddr_low),
              .wdata_in(wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end

    if (ROWS > 1) begin : g_sel
      always_ff @(posedge clk) begin
        if (re) begin
          sel_q <= raddr[AW-1:MACRO_AW];
        end
      end
    end else begin : g_nosel
      assign sel_q = '0;
    end

    assign rdata = WIDTH'(row_data[sel_q]);
  end else begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];

    // a read of the word written in the same cycle returns the old word
    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
    end
  end

endmodule
