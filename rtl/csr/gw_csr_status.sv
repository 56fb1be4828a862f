module gw_csr_status
  import gw_pkg::*;
  import gw_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // register writes
    input logic write_done,
    input logic [APB_ADDR_W-1:0] reg_addr,
    input logic [APB_DATA_W-1:0] wdata,
    input logic wstrb0,

    // queue and record state
    input logic push_malformed,
    input logic [COUNT_W-1:0] pending_count,
    input logic [TAG_W-1:0] pending_tag,
    input logic done_valid,
    input cause_e done_cause,
    input logic [ADDR_W-1:0] done_err_addr,

    // error policy of the block
    input logic abort_set,
    input logic log_failure,

    // abort
    output logic abort_write,
    output logic abort_live,
    output logic abort_wait,
    output logic abort_req,
    output logic last_pending_done,

    // error status and log
    output logic failure,
    output logic bus_error,
    output logic [ERR_W-1:0] err_status,
    output logic [ERR_W-1:0] err_kept,
    output logic [TAG_W-1:0] err_tag,
    output cause_e err_cause,
    output logic [ADDR_W-1:0] err_addr,

    // interrupts and time
    output logic [IRQ_W-1:0] irq_status,
    output logic [IRQ_W-1:0] irq_enable,
    output logic irq_done,
    output logic irq_error,
    output logic [STAT_W-1:0] cycle
);

  logic [ERR_W-1:0] err_set;
  logic [ERR_W-1:0] err_clear;
  logic [ERR_W-1:0] err_next;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;

  // abort
  assign abort_write = write_done && (reg_addr == REG_CTRL) && wdata[CTRL_ABORT];
  assign last_pending_done = done_valid && (pending_count == COUNT_W'(1));
  assign abort_live = abort_write && (pending_count != '0) && !last_pending_done;

  // the pulse reaches the sequencer a cycle after the write, which can be after its last record,
  // so the wait flag keeps DRAINING up until the drain shows or nothing is left pending
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_req  <= 1'b0;
      abort_wait <= 1'b0;
    end else begin
      abort_req <= abort_live;
      if (abort_live) begin
        abort_wait <= 1'b1;
      end else if (done_valid && ((done_cause != CAUSE_OK) || last_pending_done)) begin
        abort_wait <= 1'b0;
      end
    end
  end

  // error status
  assign failure   = done_valid && (done_cause != CAUSE_OK) && (done_cause != CAUSE_CANCELLED);
  assign bus_error = (done_cause == CAUSE_SLVERR) || (done_cause == CAUSE_DECERR);

  always_comb begin
    err_set = '0;
    err_set[ERR_MALFORMED] = push_malformed;
    err_set[ERR_ABORT] = abort_set;
    if (failure) begin
      err_set[done_cause[$clog2(ERR_W)-1:0]] = 1'b1;
    end
  end

  assign err_clear = (write_done && (reg_addr == REG_ERR_STATUS)) ? wdata[ERR_W-1:0] : '0;
  assign err_kept  = err_status & ~err_clear;
  assign err_next  = err_kept | err_set;

  // error log, cleared with the last status bit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_status <= '0;
      err_tag <= '0;
      err_cause <= CAUSE_OK;
      err_addr <= '0;
    end else begin
      err_status <= err_next;
      if (log_failure) begin
        err_tag   <= pending_tag;
        err_cause <= done_cause;
        err_addr  <= bus_error ? done_err_addr : '0;
      end else if (err_next == '0) begin
        err_tag   <= '0;
        err_cause <= CAUSE_OK;
        err_addr  <= '0;
      end
    end
  end

  // interrupts
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_DONE] = done_valid;
    irq_set[IRQ_ERROR] = failure || push_malformed;
  end

  assign irq_clear = (write_done && (reg_addr == REG_IRQ_STATUS)) ? wdata[IRQ_W-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      if (write_done && (reg_addr == REG_IRQ_ENABLE) && wstrb0) begin
        irq_enable <= wdata[IRQ_W-1:0];
      end
    end
  end

  assign irq_done  = irq_status[IRQ_DONE] && irq_enable[IRQ_DONE];
  assign irq_error = irq_status[IRQ_ERROR] && irq_enable[IRQ_ERROR];

  // cycle counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= '0;
    end else begin
      cycle <= cycle + 1'b1;
    end
  end

endmodule
