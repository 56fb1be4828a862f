module gw_pe_csa_tree #(
    parameter int WIDTH = 16,
    parameter int IN_ROWS = 9,
    parameter int OUT_ROWS = 2
) (
    input  logic [ IN_ROWS-1:0][WIDTH-1:0] in_rows,
    output logic [OUT_ROWS-1:0][WIDTH-1:0] out_rows
);

  // rows left after one level of 3:2 compressors
  function automatic int rows_after(int rows);
    return 2 * (rows / 3) + rows % 3;
  endfunction

  function automatic int rows_at(int level);
    int rows;
    rows = IN_ROWS;
    for (int v = 0; v < level; v++) begin
      rows = rows_after(rows);
    end
    return rows;
  endfunction

  function automatic int level_count();
    int rows;
    int levels;
    rows   = IN_ROWS;
    levels = 0;
    while (rows > OUT_ROWS) begin
      rows = rows_after(rows);
      levels++;
    end
    return levels;
  endfunction

  localparam int LEVELS = level_count();
  localparam int LAST_ROWS = rows_at(LEVELS);

  for (genvar v = 0; v <= LEVELS; v++) begin : g_level
    localparam int ROWS = rows_at(v);

    logic [WIDTH-1:0] row[ROWS];

    if (v == 0) begin : g_input
      for (genvar r = 0; r < ROWS; r++) begin : g_row
        assign row[r] = in_rows[r];
      end
    end else begin : g_compress
      localparam int PREVIOUS = rows_at(v - 1);
      localparam int GROUPS = PREVIOUS / 3;
      localparam int REST = PREVIOUS % 3;

      for (genvar k = 0; k < GROUPS; k++) begin : g_csa
        gw_pe_csa #(
            .WIDTH(WIDTH)
        ) u_csa (
            .a(g_level[v-1].row[3*k]),
            .b(g_level[v-1].row[3*k+1]),
            .c(g_level[v-1].row[3*k+2]),
            .sum(row[2*k]),
            .carry(row[2*k+1])
        );
      end

      for (genvar r = 0; r < REST; r++) begin : g_pass
        assign row[2*GROUPS+r] = g_level[v-1].row[3*GROUPS+r];
      end
    end
  end

  for (genvar r = 0; r < OUT_ROWS; r++) begin : g_out
    if (r < LAST_ROWS) begin : g_row
      assign out_rows[r] = g_level[LEVELS].row[r];
    end else begin : g_zero
      assign out_rows[r] = '0;
    end
  end

endmodule
