package gw_csr_pkg;
  import gw_pkg::*;

  // offsets common to every register block
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h00c;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ADDR = 12'h01c;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_CHECK = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_CYCLE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_D_TAG = 12'h06c;
  localparam logic [APB_ADDR_W-1:0] REG_PUSH = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_REC_INFO = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_REC_SATURATED = 12'h084;

  // register fields
  localparam int CHECK_W = 4;
  localparam int IRQ_W = 2;
  localparam int IRQ_DONE = 0;
  localparam int IRQ_ERROR = 1;
  localparam int ERR_W = 6;
  localparam int ERR_MALFORMED = 0;
  localparam int ERR_ABORT = 5;
  localparam int CTRL_ABORT = 0;
  localparam int STATUS_BUSY = 0;
  localparam int STATUS_DRAINING = 1;
  localparam int STATUS_FULL = 2;
  localparam int STATUS_PENDING_LSB = 4;
  localparam int STATUS_RECORDS_LSB = 8;
  localparam int STATUS_COUNT_W = 4;
  localparam int REC_INFO_VALID = 31;
  localparam int CAUSE_W = $bits(cause_e);
  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);

  // push verdicts, the checker's own codes start at CHECK_MALFORMED_MIN
  localparam logic [CHECK_W-1:0] CHECK_PASS = CHECK_W'(0);
  localparam logic [CHECK_W-1:0] CHECK_BLOCKED = CHECK_W'(1);
  localparam logic [CHECK_W-1:0] CHECK_NO_SLOT = CHECK_W'(2);
  localparam logic [CHECK_W-1:0] CHECK_MALFORMED_MIN = CHECK_W'(3);

  // a staging register after a write with byte strobes
  function automatic logic [APB_DATA_W-1:0] merge(
      logic [APB_DATA_W-1:0] old, logic [APB_DATA_W-1:0] data, logic [APB_DATA_W/8-1:0] strb);
    logic [APB_DATA_W-1:0] result;
    for (int i = 0; i < APB_DATA_W / 8; i++) begin
      result[i*8+:8] = strb[i] ? data[i*8+:8] : old[i*8+:8];
    end
    return result;
  endfunction

endpackage
