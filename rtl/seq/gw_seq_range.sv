module gw_seq_range
  import gw_pkg::*;
  import gw_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic start,
    /* verilator lint_off UNUSEDSIGNAL */
    input desc_t desc,  // bases, pitches and shapes
    /* verilator lint_on UNUSEDSIGNAL */
    output logic done,
    output logic [ADDR_W-1:0] in_hi,
    output logic [ADDR_W-1:0] wgt_hi,
    output logic [ADDR_W-1:0] param_hi,
    output logic [ADDR_W-1:0] out_hi
);

  typedef enum logic [3:0] {
    R_IDLE,
    R_MUL,
    R_IN_CH,
    R_IN_ROW,
    R_IN_END,
    R_OUT_CH,
    R_OUT_ROW,
    R_OUT_END,
    R_CHUNKS,
    R_BLOB,
    R_WGT,
    R_DONE
  } state_e;

  state_e state;
  state_e ret;
  logic [ADDR_W-1:0] mul_a;
  logic [CH_W-1:0] mul_b;
  logic [ADDR_W-1:0] mul_acc;
  logic [ADDR_W-1:0] sum;
  logic [CH_W-1:0] chunk_rest;
  logic [GROUP_W-1:0] chunks;
  logic [GROUP_W-1:0] groups;
  logic is_1x1;
  logic is_dw;

  assign is_1x1 = (desc.kernel == KERNEL_1X1);
  assign is_dw = (desc.kernel == KERNEL_DW3X3);
  assign groups = is_dw ? GROUP_W'((desc.in_channels + CH_W'(LANES - 1)) >> GROUP_SHIFT) :
      GROUP_W'(desc.out_channels >> GROUP_SHIFT);
  assign done = (state == R_DONE);

  // closed byte ranges with one add per step
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= R_IDLE;
      ret   <= R_IDLE;

      // registers that steer a state exit are cleared by reset only
      if (!rst_n) begin
        mul_b <= '0;
        chunk_rest <= '0;
        chunks <= '0;
      end
    end else begin
      case (state)
        R_IDLE: begin
          if (start) begin
            mul_a <= desc.in_ch_pitch;
            mul_b <= desc.in_channels - 1'b1;
            mul_acc <= '0;
            ret <= R_IN_CH;
            state <= R_MUL;
          end
        end

        R_MUL: begin
          if (mul_b == '0) begin
            state <= ret;
          end else begin
            if (mul_b[0]) begin
              mul_acc <= mul_acc + mul_a;
            end
            mul_a <= mul_a << 1;
            mul_b <= mul_b >> 1;
          end
        end

        R_IN_CH: begin
          sum <= desc.in_base + mul_acc;
          mul_a <= desc.in_row_pitch;
          mul_b <= CH_W'(desc.in_height - 1'b1);
          mul_acc <= '0;
          ret <= R_IN_ROW;
          state <= R_MUL;
        end

        R_IN_ROW: begin
          sum   <= sum + mul_acc;
          state <= R_IN_END;
        end

        R_IN_END: begin
          in_hi <= sum + ADDR_W'(desc.in_width) - 1'b1;
          mul_a <= desc.out_ch_pitch;
          mul_b <= desc.out_channels - 1'b1;
          mul_acc <= '0;
          ret <= R_OUT_CH;
          state <= R_MUL;
        end

        R_OUT_CH: begin
          sum <= desc.out_base + mul_acc;
          mul_a <= desc.out_row_pitch;
          mul_b <= CH_W'(desc.out_height - 1'b1);
          mul_acc <= '0;
          ret <= R_OUT_ROW;
          state <= R_MUL;
        end

        R_OUT_ROW: begin
          sum   <= sum + mul_acc;
          state <= R_OUT_END;
        end

        R_OUT_END: begin
          out_hi <= sum + ADDR_W'(desc.out_width) - 1'b1;
          param_hi <= desc.param_base + (ADDR_W'(groups) << 8) - 1'b1;
          chunks <= is_1x1 ? GROUP_W'(1) :
              is_dw ? GROUP_W'(1) : GROUP_W'((desc.in_channels + CH_W'(3)) >> 2);
          chunk_rest <= desc.in_channels;
          state <= R_CHUNKS;
        end

        // chunks of 36 channels counted by subtraction
        R_CHUNKS: begin
          if (is_1x1 && chunk_rest > CH_W'(CHUNK_1X1)) begin
            chunk_rest <= chunk_rest - CH_W'(CHUNK_1X1);
            chunks <= chunks + 1'b1;
          end else begin
            mul_a <= ADDR_W'(chunks);
            mul_b <= CH_W'(groups);
            mul_acc <= '0;
            ret <= R_BLOB;
            state <= R_MUL;
          end
        end

        R_BLOB: begin
          sum   <= is_dw ? ((mul_acc << 8) + (mul_acc << 5)) : ((mul_acc << 10) + (mul_acc << 7));
          state <= R_WGT;
        end

        R_WGT: begin
          wgt_hi <= desc.wgt_base + sum - 1'b1;
          state  <= R_DONE;
        end

        R_DONE: begin
          if (start) begin
            mul_a <= desc.in_ch_pitch;
            mul_b <= desc.in_channels - 1'b1;
            mul_acc <= '0;
            ret <= R_IN_CH;
            state <= R_MUL;
          end
        end

        default: state <= R_IDLE;
      endcase
    end
  end

endmodule
