module gw_pe_lane
  import gw_pkg::*;
(
    input logic clk,
    input logic in_valid,
    input logic stage1_valid,
    input logic stage2_valid,
    input logic [TERMS-1:0][MULTIPLES-1:0][MULT_W-1:0] shared,
    input logic [TAPS-1:0][MULTIPLES-1:0][MULT_W-1:0] own,
    input logic dw,
    input logic [TERMS-1:0][CODE_W-1:0] code,
    output logic [ACC_W-1:0] sum
);

  localparam int EXP_MAX = 4;
  localparam int PART_W = MULT_W + EXP_MAX;
  localparam int PARTS = 2 * TERMS;
  localparam int SUM_W = PART_W + $clog2(PARTS);
  localparam int TREE_ROWS = 2 * PARTS + 1;
  localparam int STAGE1_ROWS = 7;

  // removes the 2^(PART_W-1) offset of every part
  localparam logic [SUM_W-1:0] OFFSET = SUM_W'(-(PARTS * (2 ** (PART_W - 1))));

  logic [TERMS-1:0][1:0][PART_W-1:0] part;
  logic [TERMS-1:0][1:0] negate;
  logic [TREE_ROWS-1:0][SUM_W-1:0] tree_rows;
  logic [STAGE1_ROWS-1:0][SUM_W-1:0] stage1_next;
  logic [STAGE1_ROWS-1:0][SUM_W-1:0] stage1_rows;
  logic [1:0][SUM_W-1:0] stage2_next;
  logic [1:0][SUM_W-1:0] stage2_rows;
  logic [SUM_W-1:0] total;

  // term select, shift and sign
  for (genvar j = 0; j < TERMS; j++) begin : g_term
    logic [MULTIPLES-1:0][MULT_W-1:0] source;

    if (j < TAPS) begin : g_slot0
      assign source = dw ? own[j] : shared[j];
    end else begin : g_slot
      assign source = shared[j];
    end

    gw_pe_term #(
        .PART_W(PART_W)
    ) u_term (
        .code(code[j]),
        .multiples(source),
        .part(part[j]),
        .negate(negate[j])
    );

    for (genvar h = 0; h < 2; h++) begin : g_row
      assign tree_rows[2*j+h] = SUM_W'(part[j][h]);
      assign tree_rows[PARTS+2*j+h] = SUM_W'(negate[j][h]);
    end
  end

  assign tree_rows[2*PARTS] = OFFSET;

  // first compressors
  gw_pe_csa_tree #(
      .WIDTH(SUM_W),
      .IN_ROWS(TREE_ROWS),
      .OUT_ROWS(STAGE1_ROWS)
  ) u_tree1 (
      .in_rows (tree_rows),
      .out_rows(stage1_next)
  );

  always_ff @(posedge clk) begin
    if (in_valid) begin
      stage1_rows <= stage1_next;
    end
  end

  // remaining compressors
  gw_pe_csa_tree #(
      .WIDTH(SUM_W),
      .IN_ROWS(STAGE1_ROWS),
      .OUT_ROWS(2)
  ) u_tree2 (
      .in_rows (stage1_rows),
      .out_rows(stage2_next)
  );

  always_ff @(posedge clk) begin
    if (stage1_valid) begin
      stage2_rows <= stage2_next;
    end
  end

  // final add
  assign total = stage2_rows[0] + stage2_rows[1];

  always_ff @(posedge clk) begin
    if (stage2_valid) begin
      sum <= ACC_W'($signed(total));
    end
  end

endmodule
