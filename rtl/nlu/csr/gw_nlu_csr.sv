module gw_nlu_csr
  import gw_pkg::*;
  import gw_nlu_pkg::*;
(
    input logic clk,
    input logic rst_n,
    gw_apb_if.completer apb,
    gw_nlu_desc_if.csr desc,
    output logic irq_done,
    output logic irq_error
);

  // register offsets
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h00c;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_DESC = 12'h018;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_ADDR = 12'h01c;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_CHECK = 12'h020;
  localparam logic [APB_ADDR_W-1:0] REG_CYCLE = 12'h024;
  localparam logic [APB_ADDR_W-1:0] REG_D_IN_BASE = 12'h040;
  localparam logic [APB_ADDR_W-1:0] REG_D_OUT_BASE = 12'h044;
  localparam logic [APB_ADDR_W-1:0] REG_D_IN_ROW_PITCH = 12'h048;
  localparam logic [APB_ADDR_W-1:0] REG_D_IN_CH_PITCH = 12'h04c;
  localparam logic [APB_ADDR_W-1:0] REG_D_OUT_ROW_PITCH = 12'h050;
  localparam logic [APB_ADDR_W-1:0] REG_D_OUT_CH_PITCH = 12'h054;
  localparam logic [APB_ADDR_W-1:0] REG_D_SHAPE = 12'h058;
  localparam logic [APB_ADDR_W-1:0] REG_D_CHANNELS = 12'h05c;
  localparam logic [APB_ADDR_W-1:0] REG_D_FUNC = 12'h060;
  localparam logic [APB_ADDR_W-1:0] REG_D_SCALE = 12'h064;
  localparam logic [APB_ADDR_W-1:0] REG_D_OUT_ZERO = 12'h068;
  localparam logic [APB_ADDR_W-1:0] REG_D_TAG = 12'h06c;
  localparam logic [APB_ADDR_W-1:0] REG_PUSH = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_REC_INFO = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_REC_SATURATED = 12'h084;
  localparam logic [APB_ADDR_W-1:0] REG_REC_CYCLES = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_REC_POP = 12'h08c;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4757_2100;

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
  localparam int DESC_W = $bits(nlu_desc_t);

  localparam logic [CHECK_W-1:0] CHECK_PASS = CHECK_W'(0);
  localparam logic [CHECK_W-1:0] CHECK_BLOCKED = CHECK_W'(1);
  localparam logic [CHECK_W-1:0] CHECK_NO_SLOT = CHECK_W'(2);
  localparam logic [CHECK_W-1:0] CHECK_MALFORMED_MIN = CHECK_W'(3);

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    cause_e cause;
    logic [STAT_W-1:0] saturated;
    logic [STAT_W-1:0] cycles;
  } record_t;

  localparam int RECORD_W = $bits(record_t);

  typedef enum logic [1:0] {
    APB_IDLE,
    APB_CHECK,
    APB_READY
  } apb_state_e;

  apb_state_e apb_state;
  logic [APB_ADDR_W-1:0] reg_addr;
  logic [APB_DATA_W-1:0] read_data;
  logic [APB_DATA_W-1:0] prdata_q;
  logic pslverr_q;
  logic write_done;
  logic [APB_DATA_W-1:0] wdata;

  // staging
  logic [ADDR_W-1:0] in_base;
  logic [ADDR_W-1:0] out_base;
  logic [ADDR_W-1:0] in_row_pitch;
  logic [ADDR_W-1:0] in_ch_pitch;
  logic [ADDR_W-1:0] out_row_pitch;
  logic [ADDR_W-1:0] out_ch_pitch;
  logic [APB_DATA_W-1:0] shape;
  logic [APB_DATA_W-1:0] channels;
  logic [APB_DATA_W-1:0] func;
  logic [APB_DATA_W-1:0] scale;
  logic [APB_DATA_W-1:0] out_zero;
  logic [APB_DATA_W-1:0] tag;

  // push
  logic check_start;
  logic check_done;
  logic [CHECK_W-1:0] check_code;
  logic [CHECK_W-1:0] push_code;
  nlu_desc_t staged;
  nlu_desc_t push_desc;
  logic push_commit;
  logic push_accept;
  logic push_malformed;
  logic [LAYER_W-1:0] next_layer;
  logic [COUNT_W-1:0] slots_used;
  logic blocked;

  // queues
  logic desc_in_ready;
  logic [DESC_W-1:0] desc_out_data;
  logic [COUNT_W-1:0] desc_count;
  logic pending_in_ready;
  logic pending_valid;
  logic [TAG_W-1:0] pending_tag;
  logic [COUNT_W-1:0] pending_count;
  record_t record_in;
  record_t head;
  logic record_in_ready;
  logic record_valid;
  logic record_pop;
  logic [COUNT_W-1:0] record_count;

  // status and error log
  logic [IRQ_W-1:0] irq_status;
  logic [IRQ_W-1:0] irq_enable;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic [ERR_W-1:0] err_status;
  logic [ERR_W-1:0] err_set;
  logic [ERR_W-1:0] err_clear;
  logic [ERR_W-1:0] err_kept;
  logic [ERR_W-1:0] err_next;
  logic [TAG_W-1:0] err_tag;
  cause_e err_cause;
  logic [ADDR_W-1:0] err_addr;
  logic err_logged;
  logic err_log;
  logic bus_error;
  logic [CHECK_W-1:0] err_check;
  logic [STAT_W-1:0] cycle;
  logic failure;
  logic last_pending_done;

  // abort
  logic abort_write;
  logic abort_live;
  logic abort_q;
  logic abort_wait;

  // inputs without a register and queue flags seen only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign reg_addr = {apb.paddr[APB_ADDR_W-1:2], 2'b00};
  assign wdata = apb.pwdata;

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
  assign apb.pready  = rst_n && (apb_state == APB_READY);
  assign apb.pslverr = apb.pready && pslverr_q;
  assign apb.prdata  = prdata_q;

  assign check_start = (apb_state == APB_IDLE) && apb.psel && apb.pwrite && (reg_addr == REG_PUSH);
  assign write_done  = (apb_state == APB_READY) && apb.psel && apb.penable && apb.pwrite;

  // read mux
  always_comb begin
    read_data = '0;
    case (reg_addr)
      REG_ID: read_data = ID_VALUE;
      REG_STATUS: begin
        read_data[STATUS_BUSY] = (pending_count != '0);
        read_data[STATUS_DRAINING] = desc.draining || abort_wait;
        read_data[STATUS_FULL] = (slots_used == COUNT_W'(QUEUE_DEPTH));
        read_data[STATUS_PENDING_LSB+:STATUS_COUNT_W] = STATUS_COUNT_W'(pending_count);
        read_data[STATUS_RECORDS_LSB+:STATUS_COUNT_W] = STATUS_COUNT_W'(record_count);
      end
      REG_IRQ_STATUS: read_data[IRQ_W-1:0] = irq_status;
      REG_IRQ_ENABLE: read_data[IRQ_W-1:0] = irq_enable;
      REG_ERR_STATUS: read_data[ERR_W-1:0] = err_status;
      REG_ERR_DESC: read_data[TAG_W+CAUSE_W-1:0] = {err_cause, err_tag};
      REG_ERR_ADDR: read_data = err_addr;
      REG_ERR_CHECK: read_data[CHECK_W-1:0] = err_check;
      REG_CYCLE: read_data = cycle;
      REG_D_IN_BASE: read_data = in_base;
      REG_D_OUT_BASE: read_data = out_base;
      REG_D_IN_ROW_PITCH: read_data = in_row_pitch;
      REG_D_IN_CH_PITCH: read_data = in_ch_pitch;
      REG_D_OUT_ROW_PITCH: read_data = out_row_pitch;
      REG_D_OUT_CH_PITCH: read_data = out_ch_pitch;
      REG_D_SHAPE: read_data = shape;
      REG_D_CHANNELS: read_data = channels;
      REG_D_FUNC: read_data = func;
      REG_D_SCALE: read_data = scale;
      REG_D_OUT_ZERO: read_data = out_zero;
      REG_D_TAG: read_data = tag;
      REG_REC_INFO: begin
        if (record_valid) begin
          read_data[REC_INFO_VALID] = 1'b1;
          read_data[TAG_W+CAUSE_W-1:0] = {head.cause, head.tag};
        end
      end
      REG_REC_SATURATED: read_data = record_valid ? head.saturated : '0;
      REG_REC_CYCLES: read_data = record_valid ? head.cycles : '0;
      default: read_data = '0;
    endcase
  end

  // staging registers
  function automatic logic [APB_DATA_W-1:0] merge(
      logic [APB_DATA_W-1:0] old, logic [APB_DATA_W-1:0] data, logic [APB_DATA_W/8-1:0] strb);
    logic [APB_DATA_W-1:0] result;
    for (int i = 0; i < APB_DATA_W / 8; i++) begin
      result[i*8+:8] = strb[i] ? data[i*8+:8] : old[i*8+:8];
    end
    return result;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_base <= '0;
      out_base <= '0;
      in_row_pitch <= '0;
      in_ch_pitch <= '0;
      out_row_pitch <= '0;
      out_ch_pitch <= '0;
      shape <= '0;
      channels <= '0;
      func <= '0;
      scale <= '0;
      out_zero <= '0;
      tag <= '0;
      irq_enable <= '0;
    end else if (write_done) begin
      case (reg_addr)
        REG_D_IN_BASE: in_base <= merge(in_base, wdata, apb.pstrb);
        REG_D_OUT_BASE: out_base <= merge(out_base, wdata, apb.pstrb);
        REG_D_IN_ROW_PITCH: in_row_pitch <= merge(in_row_pitch, wdata, apb.pstrb);
        REG_D_IN_CH_PITCH: in_ch_pitch <= merge(in_ch_pitch, wdata, apb.pstrb);
        REG_D_OUT_ROW_PITCH: out_row_pitch <= merge(out_row_pitch, wdata, apb.pstrb);
        REG_D_OUT_CH_PITCH: out_ch_pitch <= merge(out_ch_pitch, wdata, apb.pstrb);
        REG_D_SHAPE: shape <= merge(shape, wdata, apb.pstrb);
        REG_D_CHANNELS: channels <= merge(channels, wdata, apb.pstrb);
        REG_D_FUNC: func <= merge(func, wdata, apb.pstrb);
        REG_D_SCALE: scale <= merge(scale, wdata, apb.pstrb);
        REG_D_OUT_ZERO: out_zero <= merge(out_zero, wdata, apb.pstrb);
        REG_D_TAG: tag <= merge(tag, wdata, apb.pstrb);
        REG_IRQ_ENABLE: begin
          if (apb.pstrb[0]) begin
            irq_enable <= wdata[IRQ_W-1:0];
          end
        end
        default: ;
      endcase
    end
  end

  // push checks
  gw_nlu_csr_check #(
      .CHECK_W(CHECK_W)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .start(check_start),
      .in_base(in_base),
      .out_base(out_base),
      .in_row_pitch(in_row_pitch),
      .in_ch_pitch(in_ch_pitch),
      .out_row_pitch(out_row_pitch),
      .out_ch_pitch(out_ch_pitch),
      .shape(shape),
      .channels(channels),
      .func(func),
      .scale(scale),
      .out_zero(out_zero),
      .tag(tag),
      .done(check_done),
      .code(check_code),
      .staged(staged)
  );

  // slot and error state are sampled in the commit cycle, so no record can slip in between
  assign slots_used = pending_count + record_count;
  assign blocked = (err_status != '0) || desc.draining || abort_wait;

  always_comb begin
    if (blocked) begin
      push_code = CHECK_BLOCKED;
    end else if (slots_used == COUNT_W'(QUEUE_DEPTH)) begin
      push_code = CHECK_NO_SLOT;
    end else begin
      push_code = check_code;
    end
  end

  assign push_commit = (apb_state == APB_CHECK) && check_done;
  assign push_accept = push_commit && (push_code == CHECK_PASS);
  assign push_malformed = push_commit && (push_code >= CHECK_MALFORMED_MIN);

  always_comb begin
    push_desc = staged;
    push_desc.layer = next_layer;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_layer <= '0;
      err_check  <= CHECK_PASS;
    end else if (push_commit) begin
      if (push_code == CHECK_PASS) begin
        next_layer <= next_layer + 1'b1;
      end else begin
        err_check <= push_code;
      end
    end
  end

  // descriptor queue
  gw_fifo #(
      .WIDTH(DESC_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_desc_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(push_accept),
      .in_ready(desc_in_ready),
      .in_data(push_desc),
      .out_valid(desc.desc_valid),
      .out_ready(desc.desc_ready),
      .out_data(desc_out_data),
      .count(desc_count)
  );

  assign desc.desc = nlu_desc_t'(desc_out_data);

  // tags of accepted descriptors awaiting their records
  gw_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_pending_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(push_accept),
      .in_ready(pending_in_ready),
      .in_data(staged.tag),
      .out_valid(pending_valid),
      .out_ready(desc.done_valid),
      .out_data(pending_tag),
      .count(pending_count)
  );

  // completion records
  always_comb begin
    record_in.tag = pending_tag;
    record_in.cause = desc.done.cause;
    record_in.saturated = desc.done.saturated;
    record_in.cycles = desc.done.cycles;
  end

  assign record_pop = write_done && (reg_addr == REG_REC_POP);

  gw_fifo #(
      .WIDTH(RECORD_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_record_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .flush(1'b0),
      .in_valid(desc.done_valid),
      .in_ready(record_in_ready),
      .in_data(record_in),
      .out_valid(record_valid),
      .out_ready(record_pop),
      .out_data(head),
      .count(record_count)
  );

  // abort
  assign abort_write = write_done && (reg_addr == REG_CTRL) && wdata[CTRL_ABORT];
  assign last_pending_done = desc.done_valid && (pending_count == COUNT_W'(1));
  assign abort_live = abort_write && (pending_count != '0) && !last_pending_done;

  // the pulse reaches gw_nlu_seq a cycle after the write, which can be after its last record,
  // so the wait flag keeps DRAINING up until the drain shows or nothing is left pending
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_q <= 1'b0;
      abort_wait <= 1'b0;
    end else begin
      abort_q <= abort_live;
      if (abort_live) begin
        abort_wait <= 1'b1;
      end else if (desc.done_valid && ((desc.done.cause != CAUSE_OK) || last_pending_done)) begin
        abort_wait <= 1'b0;
      end
    end
  end

  assign desc.abort_req = abort_q;

  // error status and log
  assign failure = desc.done_valid && (desc.done.cause != CAUSE_OK)
      && (desc.done.cause != CAUSE_CANCELLED);

  always_comb begin
    err_set = '0;
    err_set[ERR_MALFORMED] = push_malformed;
    err_set[ERR_ABORT] = abort_live;
    if (failure) begin
      err_set[desc.done.cause[$clog2(ERR_W)-1:0]] = 1'b1;
    end
  end

  assign err_clear = (write_done && (reg_addr == REG_ERR_STATUS)) ? wdata[ERR_W-1:0] : '0;
  assign err_kept = err_status & ~err_clear;
  assign err_next = err_kept | err_set;

  // a drain can write several ABORTED records, and an abort that ends an error drain can put
  // them ahead of the failing descriptor's, so the log takes the first bus error, or the first
  // ABORTED record when there is none, since ERR_STATUS was last zero
  assign bus_error = (desc.done.cause == CAUSE_SLVERR) || (desc.done.cause == CAUSE_DECERR);
  assign err_logged = (err_cause != CAUSE_OK) && (err_kept != '0);
  assign err_log = failure && (!err_logged || (bus_error && (err_cause == CAUSE_ABORT)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_status <= '0;
      err_tag <= '0;
      err_cause <= CAUSE_OK;
      err_addr <= '0;
    end else begin
      err_status <= err_next;
      if (err_log) begin
        err_tag   <= pending_tag;
        err_cause <= desc.done.cause;
        err_addr  <= bus_error ? desc.done.err_addr : '0;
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
    irq_set[IRQ_DONE] = desc.done_valid;
    irq_set[IRQ_ERROR] = failure || push_malformed;
  end

  assign irq_clear = (write_done && (reg_addr == REG_IRQ_STATUS)) ? wdata[IRQ_W-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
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

  assign desc.cycle = cycle;

  assign unused = ^{
    apb.paddr[1:0],
    apb.pprot,
    desc.idle,
    desc.done.layer,
    desc_in_ready,
    desc_count,
    pending_in_ready,
    pending_valid,
    record_in_ready
  };

endmodule
