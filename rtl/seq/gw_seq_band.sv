module gw_seq_band
  import gw_pkg::*;
  import gw_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic start,
    /* verilator lint_off UNUSEDSIGNAL */
    input plan_t plan,  // band geometry reads a few fields
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [MAP_W-1:0] first_row,
    output logic done,
    output logic [MAP_W-1:0] rows,
    output logic [MAP_W-1:0] tile_first,
    output logic [MAP_W-1:0] tile_rows,
    output logic signed [SIGNED_ROW_W-1:0] top
);

  typedef enum logic [2:0] {
    B_IDLE,
    B_CLIP,
    B_END,
    B_BOTTOM,
    B_LAST,
    B_COUNT
  } state_e;

  state_e state;
  logic is_1x1;
  logic [MAP_W:0] rows_left;
  logic signed [SIGNED_ROW_W-1:0] row_end;
  logic signed [SIGNED_ROW_W-1:0] bottom;
  logic signed [SIGNED_ROW_W-1:0] last;

  assign is_1x1 = (plan.kernel == KERNEL_1X1);

  // band geometry, one add per step
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= B_IDLE;
      done  <= 1'b0;

      // band registers are cleared by reset only, a flush leaves them to be loaded again
      if (!rst_n) begin
        rows_left <= '0;
        top <= '0;
        rows <= '0;
        row_end <= '0;
        bottom <= '0;
        last <= '0;
        tile_first <= '0;
        tile_rows <= '0;
      end
    end else begin
      done <= 1'b0;
      case (state)
        B_IDLE: begin
          if (start) begin
            rows_left <= (MAP_W + 1)'(plan.calc_height) - (MAP_W + 1)'(first_row);
            top <= (SIGNED_ROW_W'(first_row) << plan.stride2) - SIGNED_ROW_W'(plan.pad_top);
            state <= B_CLIP;
          end
        end

        B_CLIP: begin
          rows  <= (rows_left < (MAP_W + 1)'(plan.band_rows)) ? MAP_W'(rows_left) : plan.band_rows;
          state <= B_END;
        end

        B_END: begin
          row_end <= top + (SIGNED_ROW_W'(rows) << plan.stride2);
          tile_first <= top[SIGNED_ROW_W-1] ? '0 : MAP_W'(top);
          state <= B_BOTTOM;
        end

        B_BOTTOM: begin
          bottom <= row_end + SIGNED_ROW_W'(plan.stride2 ? 1 : 2);
          state  <= B_LAST;
        end

        B_LAST: begin
          last  <= (bottom >= SIGNED_ROW_W'(plan.in_height)) ? SIGNED_ROW_W'(plan.in_height) : bottom;
          state <= B_COUNT;
        end

        B_COUNT: begin
          tile_rows <= is_1x1 ? rows : MAP_W'(last - SIGNED_ROW_W'(tile_first));
          done <= 1'b1;
          state <= B_IDLE;
        end

        default: state <= B_IDLE;
      endcase
    end
  end

endmodule
