module gw_nlu_csr
  import gw_pkg::*;
  import gw_nlu_pkg::*;
  import gw_csr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    gw_apb_if.completer apb,
    gw_nlu_desc_if.csr desc,
    output logic irq_done,
    output logic irq_error
);

  // register offsets of the nonlinear unit
  localparam logic [APB_ADDR_W-1:0] REG_ERR_DESC = 12'h018;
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
  localparam logic [APB_ADDR_W-1:0] REG_REC_CYCLES = 12'h088;
  localparam logic [APB_ADDR_W-1:0] REG_REC_POP = 12'h08c;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h4757_2100;

  localparam int DESC_W = $bits(nlu_desc_t);

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    cause_e cause;
    logic [STAT_W-1:0] saturated;
    logic [STAT_W-1:0] cycles;
  } record_t;

  localparam int RECORD_W = $bits(record_t);

  logic [APB_ADDR_W-1:0] reg_addr;
  logic [APB_DATA_W-1:0] read_data;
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
  nlu_desc_t staged;
  nlu_desc_t push_desc;
  logic push_commit;
  logic push_accept;
  logic push_malformed;
  logic [LAYER_W-1:0] next_layer;
  logic full;
  logic blocked;

  // queues
  logic [DESC_W-1:0] desc_out_data;
  logic [TAG_W-1:0] pending_tag;
  logic [COUNT_W-1:0] pending_count;
  record_t record_in;
  record_t head;
  logic record_valid;
  logic record_pop;
  logic [COUNT_W-1:0] record_count;

  // status and error log
  logic [IRQ_W-1:0] irq_status;
  logic [IRQ_W-1:0] irq_enable;
  logic [ERR_W-1:0] err_status;
  logic [ERR_W-1:0] err_kept;
  logic [TAG_W-1:0] err_tag;
  cause_e err_cause;
  logic [ADDR_W-1:0] err_addr;
  logic [CHECK_W-1:0] err_check;
  logic [STAT_W-1:0] cycle;
  logic failure;
  logic bus_error;
  logic err_logged;
  logic err_log;
  logic last_pending_done;

  // abort
  logic abort_write;
  logic abort_live;
  logic abort_wait;
  logic abort_set;

  // inputs without a register, and abort terms read only by the engine's rule
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wdata = apb.pwdata;

  // APB access
  gw_csr_apb u_apb (
      .clk(clk),
      .rst_n(rst_n),
      .apb(apb),
      .read_data(read_data),
      .reg_addr(reg_addr),
      .write_done(write_done),
      .check_done(check_done),
      .push_accept(push_accept),
      .check_start(check_start),
      .push_commit(push_commit)
  );

  // read mux
  always_comb begin
    read_data = '0;
    case (reg_addr)
      REG_ID: read_data = ID_VALUE;
      REG_STATUS: begin
        read_data[STATUS_BUSY] = (pending_count != '0);
        read_data[STATUS_DRAINING] = desc.draining || abort_wait;
        read_data[STATUS_FULL] = full;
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

  assign blocked = (err_status != '0) || desc.draining || abort_wait;

  always_comb begin
    push_desc = staged;
    push_desc.layer = next_layer;
  end

  // completion records
  always_comb begin
    record_in.tag = pending_tag;
    record_in.cause = desc.done.cause;
    record_in.saturated = desc.done.saturated;
    record_in.cycles = desc.done.cycles;
  end

  assign record_pop = write_done && (reg_addr == REG_REC_POP);

  // push commit and queues
  gw_csr_queue #(
      .DESC_W  (DESC_W),
      .RECORD_W(RECORD_W)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_commit(push_commit),
      .check_code(check_code),
      .blocked(blocked),
      .push_desc(push_desc),
      .push_tag(staged.tag),
      .push_accept(push_accept),
      .push_malformed(push_malformed),
      .next_layer(next_layer),
      .err_check(err_check),
      .full(full),
      .desc_valid(desc.desc_valid),
      .desc_ready(desc.desc_ready),
      .desc(desc_out_data),
      .done_valid(desc.done_valid),
      .record_in(record_in),
      .record_pop(record_pop),
      .pending_tag(pending_tag),
      .pending_count(pending_count),
      .record_valid(record_valid),
      .head(head),
      .record_count(record_count)
  );

  assign desc.desc = nlu_desc_t'(desc_out_data);

  // an abort counts only when it takes effect, with a descriptor still waiting for its record
  assign abort_set = abort_live;

  // a drain can write several ABORTED records, and an abort that ends an error drain can put
  // them ahead of the failing descriptor's, so the log takes the first bus error, or the first
  // ABORTED record when there is none, since ERR_STATUS was last zero
  assign err_logged = (err_cause != CAUSE_OK) && (err_kept != '0);
  assign err_log = failure && (!err_logged || (bus_error && (err_cause == CAUSE_ABORT)));

  // abort, error status, interrupts and cycle counter
  gw_csr_status u_status (
      .clk(clk),
      .rst_n(rst_n),
      .write_done(write_done),
      .reg_addr(reg_addr),
      .wdata(wdata),
      .wstrb0(apb.pstrb[0]),
      .push_malformed(push_malformed),
      .pending_count(pending_count),
      .pending_tag(pending_tag),
      .done_valid(desc.done_valid),
      .done_cause(desc.done.cause),
      .done_err_addr(desc.done.err_addr),
      .abort_set(abort_set),
      .log_failure(err_log),
      .abort_write(abort_write),
      .abort_live(abort_live),
      .abort_wait(abort_wait),
      .abort_req(desc.abort_req),
      .last_pending_done(last_pending_done),
      .failure(failure),
      .bus_error(bus_error),
      .err_status(err_status),
      .err_kept(err_kept),
      .err_tag(err_tag),
      .err_cause(err_cause),
      .err_addr(err_addr),
      .irq_status(irq_status),
      .irq_enable(irq_enable),
      .irq_done(irq_done),
      .irq_error(irq_error),
      .cycle(cycle)
  );

  assign desc.cycle = cycle;

  assign unused = ^{desc.idle, desc.done.layer, abort_write, last_pending_done};

endmodule
