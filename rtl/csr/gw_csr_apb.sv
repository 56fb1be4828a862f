module gw_csr_apb
  import gw_pkg::*;
  import gw_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    gw_apb_if.completer apb,

    // register file side
    input logic [APB_DATA_W-1:0] read_data,
    output logic [APB_ADDR_W-1:0] reg_addr,
    output logic write_done,

    // push check
    input  logic check_done,
    input  logic push_accept,
    output logic check_start,
    output logic push_commit
);

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_CHECK,
    APB_READY
  } apb_state_e;

  apb_state_e apb_state;
  logic [APB_DATA_W-1:0] prdata_q;
  logic pslverr_q;

  // byte offsets and protection carry nothing a register uses
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign reg_addr = {apb.paddr[APB_ADDR_W-1:2], 2'b00};

  // read data is sampled in the setup phase and held in a flop, so prdata leaves the block
  // registered and the read still completes without a wait state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apb_state <= APB_IDLE;
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else begin
      case (apb_state)
        APB_IDLE: begin
          if (apb.psel) begin
            if (apb.pwrite && (reg_addr == REG_PUSH)) begin
              apb_state <= APB_CHECK;
            end else begin
              apb_state <= APB_READY;
            end
            prdata_q <= apb.pwrite ? '0 : read_data;
          end
        end
        APB_CHECK: begin
          if (check_done) begin
            apb_state <= APB_READY;
            pslverr_q <= !push_accept;
          end
        end
        default: begin
          apb_state <= APB_IDLE;
          prdata_q  <= '0;
          pslverr_q <= 1'b0;
        end
      endcase
    end
  end

  // pready is gated by reset, so that no transfer completes in the first reset cycle
  assign apb.pready = rst_n && (apb_state == APB_READY);
  assign apb.pslverr = apb.pready && pslverr_q;
  assign apb.prdata = prdata_q;

  assign check_start = (apb_state == APB_IDLE) && apb.psel && apb.pwrite && (reg_addr == REG_PUSH);
  assign push_commit = (apb_state == APB_CHECK) && check_done;
  assign write_done = (apb_state == APB_READY) && apb.psel && apb.penable && apb.pwrite;

  assign unused = ^{apb.paddr[1:0], apb.pprot};

endmodule
