module tb_gw_csr;
  import gw_pkg::*;

  // register offsets
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] CTRL = 12'h004;
  localparam logic [11:0] STATUS = 12'h008;
  localparam logic [11:0] IRQ_STATUS = 12'h00c;
  localparam logic [11:0] IRQ_ENABLE = 12'h010;
  localparam logic [11:0] ERR_STATUS = 12'h014;
  localparam logic [11:0] ERR_LAYER = 12'h018;
  localparam logic [11:0] ERR_ADDR = 12'h01c;
  localparam logic [11:0] ERR_CHECK = 12'h020;
  localparam logic [11:0] CYCLE = 12'h024;
  localparam logic [11:0] D_IN_BASE = 12'h040;
  localparam logic [11:0] D_TAG = 12'h06c;
  localparam logic [11:0] PUSH = 12'h070;
  localparam logic [11:0] REC_INFO = 12'h080;
  localparam logic [11:0] REC_SATURATED = 12'h084;
  localparam logic [11:0] REC_ACTIVE = 12'h088;
  localparam logic [11:0] REC_BUSY = 12'h08c;
  localparam logic [11:0] REC_FIRST_BEAT = 12'h090;
  localparam logic [11:0] REC_LAST_BEAT = 12'h094;
  localparam logic [11:0] REC_POP = 12'h098;

  // staging word order, as in D_IN_BASE to D_TAG
  localparam int S_IN_BASE = 0;
  localparam int S_OUT_BASE = 1;
  localparam int S_WGT_BASE = 2;
  localparam int S_PARAM_BASE = 3;
  localparam int S_IN_ROW = 4;
  localparam int S_IN_CH = 5;
  localparam int S_OUT_ROW = 6;
  localparam int S_OUT_CH = 7;
  localparam int S_SHAPE = 8;
  localparam int S_CHANNELS = 9;
  localparam int S_MODE = 10;
  localparam int S_TAG = 11;
  localparam int STAGE_WORDS = 12;

  localparam int PUSH_WAIT_MAX = 64;
  localparam longint TOP = 64'h1_0000_0000;

  typedef logic [31:0] stage_t[STAGE_WORDS];

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    cause_e cause;
    logic [31:0] saturated;
    logic [31:0] active_cycles;
    logic [31:0] busy_cycles;
    logic [31:0] first_beat;
    logic [31:0] last_beat;
  } expect_record_t;

  logic clk;
  logic rst_n;
  logic irq_done;
  logic irq_error;
  longint tb_cycle;
  int errors;
  int push_waits_max;

  gw_apb_if apb ();
  gw_desc_if desc ();

  gw_csr u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .apb(apb.completer),
      .desc(desc.csr),
      .irq_done(irq_done),
      .irq_error(irq_error)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(posedge clk) begin
    tb_cycle <= tb_cycle + 1;
  end

  `include "gw_csr_tb_bus.svh"

  // reference checks and shapes
  function automatic int model_check(input stage_t s, input bit blocked, input int slots,
                                     output desc_t d);
    longint w, h, c, co, kernel, stride, pt, pb, pl, pr, k;
    longint span_h, span_w, hc, wc, ho, wo;
    longint groups, chunks, block, wgt_bytes;
    longint in_end, out_end, wgt_end, param_end;
    w = longint'(s[S_SHAPE][9:0]);
    h = longint'(s[S_SHAPE][25:16]);
    c = longint'(s[S_CHANNELS][10:0]);
    co = longint'(s[S_CHANNELS][26:16]);
    kernel = longint'(s[S_MODE][1:0]);
    stride = s[S_MODE][4] ? 2 : 1;
    pt = longint'(s[S_MODE][8]);
    pb = longint'(s[S_MODE][9]);
    pl = longint'(s[S_MODE][10]);
    pr = longint'(s[S_MODE][11]);
    k = (kernel == 1) ? 1 : 3;
    span_h = h + pt + pb - k;
    span_w = w + pl + pr - k;
    hc = (span_h < 0) ? 0 : span_h / stride + 1;
    wc = (span_w < 0) ? 0 : span_w / stride + 1;
    ho = s[S_MODE][5] ? hc / 2 : hc;
    wo = s[S_MODE][5] ? wc / 2 : wc;

    d = '0;
    d.tag = s[S_TAG][15:0];
    d.in_base = s[S_IN_BASE];
    d.out_base = s[S_OUT_BASE];
    d.wgt_base = s[S_WGT_BASE];
    d.param_base = s[S_PARAM_BASE];
    d.in_row_pitch = s[S_IN_ROW];
    d.in_ch_pitch = s[S_IN_CH];
    d.out_row_pitch = s[S_OUT_ROW];
    d.out_ch_pitch = s[S_OUT_CH];
    d.in_width = MAP_W'(w);
    d.in_height = MAP_W'(h);
    d.in_channels = CH_W'(c);
    d.out_channels = CH_W'(co);
    d.kernel = kernel_e'(s[S_MODE][1:0]);
    d.stride2 = s[S_MODE][4];
    d.pool = s[S_MODE][5];
    d.pad_top = s[S_MODE][8];
    d.pad_bottom = s[S_MODE][9];
    d.pad_left = s[S_MODE][10];
    d.pad_right = s[S_MODE][11];
    d.zx = s[S_MODE][23:16];
    d.conv_width = MAP_W'(wc);
    d.conv_height = MAP_W'(hc);
    d.out_width = MAP_W'(wo);
    d.out_height = MAP_W'(ho);

    if (blocked) return 1;
    if (slots >= QUEUE_DEPTH) return 2;
    if ((s[S_SHAPE] & 32'hfc00_fc00) != 0 || (s[S_CHANNELS] & 32'hf800_f800) != 0 ||
        (s[S_MODE] & 32'hff00_f0cc) != 0 || (s[S_TAG] & 32'hffff_0000) != 0 || kernel == 3)
      return 3;
    if (w == 0 || w > 512 || h == 0 || h > 512 || c == 0 || c > 1024 || co == 0 || co > 1024)
      return 4;
    if (kernel == 2 ? (co != c) : (co % 16 != 0)) return 5;
    if (kernel == 1 && (pt + pb + pl + pr) != 0) return 6;
    if (hc <= 0 || wc <= 0 || ho <= 0 || wo <= 0) return 7;

    groups = (kernel == 2) ? (c + 15) / 16 : co / 16;
    chunks = (kernel == 0) ? (c + 3) / 4 : (kernel == 1) ? (c + 35) / 36 : 1;
    block = (kernel == 2) ? 288 : 1152;
    wgt_bytes = groups * chunks * block;
    in_end = longint'(s[S_IN_BASE]) + (c - 1) * longint'(s[S_IN_CH]) +
        (h - 1) * longint'(s[S_IN_ROW]) + w - 1;
    out_end = longint'(s[S_OUT_BASE]) + (co - 1) * longint'(s[S_OUT_CH]) +
        (ho - 1) * longint'(s[S_OUT_ROW]) + wo - 1;
    wgt_end = longint'(s[S_WGT_BASE]) + wgt_bytes - 1;
    param_end = longint'(s[S_PARAM_BASE]) + 256 * groups - 1;
    if (in_end >= TOP || out_end >= TOP || wgt_end >= TOP || param_end >= TOP) return 8;
    if ((longint'(s[S_OUT_BASE]) <= in_end && longint'(s[S_IN_BASE]) <= out_end) ||
        (longint'(s[S_OUT_BASE]) <= wgt_end && longint'(s[S_WGT_BASE]) <= out_end) ||
        (longint'(s[S_OUT_BASE]) <= param_end && longint'(s[S_PARAM_BASE]) <= out_end))
      return 9;
    return 0;
  endfunction

  // stand-in engine
  int seq_ready_pct;
  int seq_latency_min;
  int seq_latency_max;
  bit seq_hold;
  bit seq_no_drain;
  cause_e plan_cause[int];
  logic [31:0] plan_addr[int];
  desc_t held[$];
  longint held_due[$];
  desc_t expect_desc[$];
  expect_record_t expect_record[$];
  bit drain;
  bit fail_next;
  cause_e fail_cause;
  int drain_wait;
  int abort_pulses;
  int seq_drain_min;
  int race_same;
  int race_late;
  int done_count;

  task automatic emit(input desc_t d, input cause_e cause);
    done_t done;
    expect_record_t record;
    done.layer = d.layer;
    done.cause = cause;
    done.err_addr = plan_addr.exists(int'(d.tag)) ? plan_addr[int'(d.tag)] : $urandom;
    done.saturated = $urandom;
    done.active_cycles = $urandom;
    done.busy_cycles = $urandom;
    done.first_beat = $urandom;
    done.last_beat = $urandom;
    desc.done <= done;
    desc.done_valid <= 1'b1;
    record.tag = d.tag;
    record.cause = cause;
    record.saturated = done.saturated;
    record.active_cycles = done.active_cycles;
    record.busy_cycles = done.busy_cycles;
    record.first_beat = done.first_beat;
    record.last_beat = done.last_beat;
    expect_record.push_back(record);
    done_count++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      held.delete();
      held_due.delete();
      drain = 1'b0;
      fail_next = 1'b0;
      desc.desc_ready <= 1'b0;
      desc.done_valid <= 1'b0;
      desc.done <= '0;
      desc.draining <= 1'b0;
      desc.idle <= 1'b1;
    end else begin
      desc.done_valid <= 1'b0;

      if (desc.abort_req) begin
        abort_pulses++;
        if (!drain && (held.size() != 0 || desc.desc_valid)) begin
          drain = 1'b1;
          fail_next = 1'b1;
          fail_cause = CAUSE_ABORT;
          drain_wait = $urandom_range(seq_drain_min, seq_drain_min + 10);
        end
      end

      if (desc.desc_valid && desc.desc_ready) begin
        if (expect_desc.size() == 0) begin
          check(1'b0, "descriptor without a push");
        end else begin
          check(desc.desc === expect_desc[0], $sformatf(
                "descriptor mismatch\n  got      %p\n  expected %p", desc.desc, expect_desc[0]));
          void'(expect_desc.pop_front());
        end
        held.push_back(desc.desc);
        held_due.push_back(tb_cycle + longint'($urandom_range(seq_latency_min, seq_latency_max)));
      end
      desc.desc_ready <= drain || ($urandom_range(0, 99) < seq_ready_pct);

      if (drain) begin
        if (drain_wait > 0) begin
          drain_wait--;
        end else if (held.size() != 0) begin
          emit(held[0], fail_next ? fail_cause : CAUSE_CANCELLED);
          fail_next = 1'b0;
          void'(held.pop_front());
          void'(held_due.pop_front());
        end else if (!desc.desc_valid) begin
          drain = 1'b0;
          fail_next = 1'b0;
        end
      end else if (!seq_hold && held.size() != 0 && tb_cycle >= held_due[0]) begin
        cause_e cause;
        cause = plan_cause.exists(int'(held[0].tag)) ? plan_cause[int'(held[0].tag)] : CAUSE_OK;
        if (cause == CAUSE_OK || seq_no_drain) begin
          emit(held[0], cause);
          void'(held.pop_front());
          void'(held_due.pop_front());
        end else begin
          drain = 1'b1;
          fail_next = 1'b1;
          fail_cause = cause;
          drain_wait = $urandom_range(seq_drain_min, seq_drain_min + 10);
        end
      end
      desc.draining <= drain;
      desc.idle <= (held.size() == 0);
    end
  end

  // abort race coverage
  always @(posedge clk) begin
    if (rst_n && u_dut.abort_idle && desc.done_valid) begin
      race_same++;
    end
    if (rst_n && u_dut.abort_wait && u_dut.last_pending_done && desc.done.cause == CAUSE_OK) begin
      race_late++;
    end
  end

  `include "gw_csr_tb_stage.svh"

  // push the staged descriptor and check the answer against the model
  task automatic push_checked(input int expect_code = -1, output int code);
    desc_t d;
    int slots;
    bit blocked;
    bit refused;
    int waits;
    logic [31:0] data;
    status_slots(slots, blocked);
    code = model_check(stage, blocked, slots, d);
    if (expect_code >= 0) begin
      check(code == expect_code, $sformatf("model gives code %0d, test wants %0d", code, expect_code
            ));
    end
    d.layer = LAYER_W'(next_layer);
    if (code == 0) begin
      expect_desc.push_back(d);
    end
    push(refused, waits);
    check(refused == (code != 0), $sformatf("push refused=%0d, expected code %0d", refused, code));
    if (refused) begin
      read(ERR_CHECK, data);
      check(data == 32'(code), $sformatf("ERR_CHECK %0d, expected %0d", data, code));
      read(ERR_STATUS, data);
      if (code >= 3) begin
        check(data[0], "MALFORMED not set");
      end
    end else begin
      next_layer++;
    end
    if (refused && code == 0) begin
      void'(expect_desc.pop_back());
    end
  endtask

  task automatic check_record();
    logic [31:0] data;
    expect_record_t e;
    if (expect_record.size() == 0) begin
      check(1'b0, "record without a completion");
      return;
    end
    e = expect_record.pop_front();
    read(REC_INFO, data);
    check(data == {1'b1, 11'd0, 4'(e.cause), e.tag}, $sformatf(
          "REC_INFO %08h, expected tag %04h cause %0d", data, e.tag, e.cause));
    expect_reg(REC_SATURATED, e.saturated, "REC_SATURATED");
    expect_reg(REC_ACTIVE, e.active_cycles, "REC_ACTIVE");
    expect_reg(REC_BUSY, e.busy_cycles, "REC_BUSY");
    expect_reg(REC_FIRST_BEAT, e.first_beat, "REC_FIRST_BEAT");
    expect_reg(REC_LAST_BEAT, e.last_beat, "REC_LAST_BEAT");
    write(REC_POP, 32'h0);
  endtask

  // a legal layer with separate regions for its tensors
  function automatic stage_t legal_stage(input int kernel);
    stage_t s;
    int w, h, c, co, wo, ho, irp, orp;
    bit stride2, pool;
    logic [3:0] pads;
    w = $urandom_range(4, 512);
    h = $urandom_range(4, 512);
    c = $urandom_range(1, 1024);
    co = (kernel == 2) ? c : 16 * $urandom_range(1, 64);
    stride2 = 1'($urandom_range(0, 1));
    pool = 1'($urandom_range(0, 1));
    pads = (kernel == 1) ? 4'd0 : 4'($urandom);
    irp = w + $urandom_range(0, 64);
    wo = w;
    ho = h;
    orp = wo + $urandom_range(0, 64);
    s[S_IN_BASE] = $urandom_range(0, 32'h0fff_ffff);
    s[S_IN_ROW] = irp;
    s[S_IN_CH] = irp * h + $urandom_range(0, 256);
    s[S_OUT_BASE] = 32'h4000_0000 + $urandom_range(0, 32'h0fff_ffff);
    s[S_OUT_ROW] = orp;
    s[S_OUT_CH] = orp * ho + $urandom_range(0, 256);
    s[S_WGT_BASE] = 32'h8000_0000 + $urandom_range(0, 32'h0fff_ffff);
    s[S_PARAM_BASE] = 32'hc000_0000 + $urandom_range(0, 32'h0fff_ffff);
    s[S_SHAPE] = {6'd0, 10'(h), 6'd0, 10'(w)};
    s[S_CHANNELS] = {5'd0, 11'(co), 5'd0, 11'(c)};
    s[S_MODE] = {8'd0, 8'($urandom), 4'd0, pads, 2'd0, pool, stride2, 2'd0, 2'(kernel)};
    s[S_TAG] = {16'd0, 16'($urandom)};
    return s;
  endfunction

  function automatic stage_t small_stage(input int tag);
    stage_t s;
    s = legal_stage(0);
    s[S_SHAPE] = {6'd0, 10'd8, 6'd0, 10'd8};
    s[S_CHANNELS] = {5'd0, 11'd16, 5'd0, 11'd4};
    s[S_MODE] = 32'h0000_0f00;
    s[S_IN_ROW] = 8;
    s[S_IN_CH] = 64;
    s[S_OUT_ROW] = 8;
    s[S_OUT_CH] = 64;
    s[S_TAG] = 32'(tag[15:0]);
    return s;
  endfunction

  // range ends of a staged layer, for edge placement
  function automatic void spans(input stage_t s, output longint in_len, output longint out_len,
                                output longint wgt_len, output longint param_len);
    desc_t d;
    longint c, co, groups, chunks;
    void'(model_check(s, 1'b0, 0, d));
    c = longint'(d.in_channels);
    co = longint'(d.out_channels);
    in_len = (c - 1) * longint'(d.in_ch_pitch) + (longint'(d.in_height) - 1) *
        longint'(d.in_row_pitch) + longint'(d.in_width);
    out_len = (co - 1) * longint'(d.out_ch_pitch) + (longint'(d.out_height) - 1) *
        longint'(d.out_row_pitch) + longint'(d.out_width);
    groups = (d.kernel == KERNEL_DW3X3) ? (c + 15) / 16 : co / 16;
    chunks = (d.kernel == KERNEL_3X3) ? (c + 3) / 4 : (d.kernel == KERNEL_1X1) ? (c + 35) / 36 : 1;
    wgt_len = groups * chunks * ((d.kernel == KERNEL_DW3X3) ? 288 : 1152);
    param_len = 256 * groups;
  endfunction

  function automatic stage_t mutate(input stage_t base, input int kind);
    stage_t s;
    longint in_len, out_len, wgt_len, param_len, end_addr, len;
    int which;
    int edge_offset;
    s = base;
    spans(s, in_len, out_len, wgt_len, param_len);
    edge_offset = $urandom_range(0, 2) - 1;
    case (kind)
      1: begin
        which = $urandom_range(0, 4);
        case (which)
          0: s[S_SHAPE] |= 32'hfc00_fc00 & (32'h1 << $urandom_range(10, 31));
          1: s[S_CHANNELS] |= 32'hf800_f800 & (32'h1 << $urandom_range(11, 31));
          2: s[S_MODE] |= 32'hff00_f0cc & (32'h1 << $urandom_range(2, 31));
          3: s[S_TAG] |= 32'h1 << $urandom_range(16, 31);
          default: s[S_MODE][1:0] = 2'd3;
        endcase
      end
      2: begin
        which = $urandom_range(0, 3);
        case (which)
          0: s[S_SHAPE][9:0] = $urandom_range(0, 1) ? 10'd0 : 10'($urandom_range(513, 1023));
          1: s[S_SHAPE][25:16] = $urandom_range(0, 1) ? 10'd0 : 10'($urandom_range(513, 1023));
          2: s[S_CHANNELS][10:0] = $urandom_range(0, 1) ? 11'd0 : 11'($urandom_range(1025, 2047));
          default:
          s[S_CHANNELS][26:16] = $urandom_range(0, 1) ? 11'd0 : 11'($urandom_range(1025, 2047));
        endcase
      end
      3: s[S_CHANNELS][26:16] = s[S_CHANNELS][26:16] + 11'($urandom_range(1, 15));
      4: begin
        s[S_MODE][1:0] = 2'd1;
        s[S_CHANNELS][26:16] = 11'(16 * $urandom_range(1, 64));
        s[S_MODE][11:8] = 4'($urandom_range(1, 15));
      end
      5: begin
        s[S_SHAPE][9:0]   = 10'($urandom_range(1, 4));
        s[S_SHAPE][25:16] = 10'($urandom_range(1, 4));
      end
      6: begin
        which = $urandom_range(0, 3);
        case (which)
          0: begin
            len = in_len;
            s[S_IN_BASE] = 32'(TOP - len + edge_offset);
          end
          1: begin
            len = out_len;
            s[S_OUT_BASE] = 32'(TOP - len + edge_offset);
          end
          2: begin
            len = wgt_len;
            s[S_WGT_BASE] = 32'(TOP - len + edge_offset);
          end
          default: begin
            len = param_len;
            s[S_PARAM_BASE] = 32'(TOP - len + edge_offset);
          end
        endcase
      end
      7: begin
        which = $urandom_range(0, 2);
        case (which)
          0: end_addr = longint'(s[S_IN_BASE]) + in_len - 1;
          1: end_addr = longint'(s[S_WGT_BASE]) + wgt_len - 1;
          default: end_addr = longint'(s[S_PARAM_BASE]) + param_len - 1;
        endcase
        if ($urandom_range(0, 1) == 1) begin
          s[S_OUT_BASE] = 32'(end_addr + longint'(edge_offset + 1));
        end else begin
          case (which)
            0: len = longint'(s[S_IN_BASE]);
            1: len = longint'(s[S_WGT_BASE]);
            default: len = longint'(s[S_PARAM_BASE]);
          endcase
          s[S_OUT_BASE] = 32'(len - out_len + longint'(edge_offset));
        end
      end
      8: begin
        which = $urandom_range(0, 3);
        s[S_IN_ROW+which] = $urandom;
      end
      default: ;
    endcase
    return s;
  endfunction

  // tests
  task automatic test_reset_values();
    logic [31:0] first;
    logic [31:0] second;
    $display("test: reset values");
    expect_reg(ID, 32'h4757_0100, "ID");
    for (int offset = 4; offset < 12'h0a0; offset += 4) begin
      if (offset != int'(CYCLE)) begin
        expect_reg(12'(offset), 32'h0, "reset");
      end
    end
    expect_reg(12'hffc, 32'h0, "unlisted");
    expect_reg(12'h3a0, 32'h0, "unlisted");
    check(!irq_done && !irq_error, "interrupt after reset");
    read(CYCLE, first);
    read(CYCLE, second);
    check(second - first == 2, $sformatf("CYCLE stepped by %0d over one read", second - first));
    first = desc.cycle;
    @(negedge clk);
    check(desc.cycle == first + 1, "cycle port");
  endtask

  task automatic test_register_access();
    $display("test: register access");
    for (int i = 0; i < STAGE_WORDS; i++) begin
      write(D_IN_BASE + 12'(4 * i), 32'hffff_ffff);
      write_strb(D_IN_BASE + 12'(4 * i), 32'h1234_5678, 4'b0101);
      expect_reg(D_IN_BASE + 12'(4 * i), 32'hff34_ff78, "strobed");
      write(D_IN_BASE + 12'(4 * i) | 12'h3, 32'h0);
      expect_reg(D_IN_BASE + 12'(4 * i), 32'h0, "low address bits");
    end
    write(ID, 32'h0);
    write(STATUS, 32'hffff_ffff);
    write(ERR_CHECK, 32'hffff_ffff);
    write(CYCLE, 32'h0);
    write(REC_INFO, 32'hffff_ffff);
    write(12'h800, 32'hffff_ffff);
    expect_reg(ID, 32'h4757_0100, "ID after write");
    expect_reg(STATUS, 32'h0, "STATUS after write");
    expect_reg(ERR_CHECK, 32'h0, "ERR_CHECK after write");
    expect_reg(12'h800, 32'h0, "unlisted after write");
    write_strb(IRQ_ENABLE, 32'h3, 4'b1110);
    expect_reg(IRQ_ENABLE, 32'h0, "IRQ_ENABLE without strobe");
    write(IRQ_ENABLE, 32'hffff_ffff);
    expect_reg(IRQ_ENABLE, 32'h3, "IRQ_ENABLE");
    write(IRQ_ENABLE, 32'h0);
    write(CTRL, 32'h0);
    expect_reg(ERR_STATUS, 32'h0, "CTRL write of zero");
  endtask

  task automatic test_check_codes();
    stage_t s;
    int code;
    $display("test: check codes");
    write(ERR_STATUS, 32'h3f);
    s = small_stage(16'h0101);
    s[S_MODE][3] = 1'b1;
    write_stage(s);
    push_checked(3, code);
    expect_reg(ERR_STATUS, 32'h1, "MALFORMED");
    expect_reg(IRQ_STATUS, 32'h2, "IRQ ERROR on malformed");
    clear_errors();
    s = small_stage(16'h0102);
    s[S_SHAPE][25:16] = 10'd513;
    write_stage(s);
    push_checked(4, code);
    clear_errors();
    s = small_stage(16'h0103);
    s[S_CHANNELS][26:16] = 11'd24;
    write_stage(s);
    push_checked(5, code);
    clear_errors();
    s[S_MODE][1:0] = 2'd2;
    write_stage(s);
    push_checked(5, code);
    clear_errors();
    s = small_stage(16'h0104);
    s[S_MODE][1:0] = 2'd1;
    write_stage(s);
    push_checked(6, code);
    clear_errors();
    s = small_stage(16'h0105);
    s[S_SHAPE] = {6'd0, 10'd1, 6'd0, 10'd1};
    s[S_MODE] = 32'h0000_0130;
    write_stage(s);
    push_checked(7, code);
    clear_errors();
    s = small_stage(16'h0106);
    s[S_SHAPE] = {6'd0, 10'd3, 6'd0, 10'd3};
    s[S_MODE] = 32'h0000_0020;
    write_stage(s);
    push_checked(7, code);
    clear_errors();
    s = small_stage(16'h0107);
    s[S_WGT_BASE] = 32'hffff_ffff - 32'd1152 + 32'd2;
    write_stage(s);
    push_checked(8, code);
    clear_errors();
    s[S_WGT_BASE] = 32'hffff_ffff - 32'd1152 + 32'd1;
    write_stage(s);
    push_checked(0, code);
    s = small_stage(16'h0108);
    s[S_OUT_BASE] = s[S_IN_BASE] + 32'd100;
    write_stage(s);
    push_checked(9, code);
    clear_errors();
    wait_quiet();
    pop_all();
    write(IRQ_STATUS, 32'h3);

    // bad fields behind a blocked push still give code 1
    s[S_MODE][1:0] = 2'd3;
    write_stage(s);
    write(CTRL, 32'h1);
    expect_reg(ERR_STATUS, 32'h20, "abort without a pending layer");
    push_checked(1, code);
    expect_reg(ERR_STATUS, 32'h20, "code 1 is not malformed");
    expect_reg(IRQ_STATUS, 32'h0, "code 1 raises no interrupt");
    clear_errors();
  endtask

  int code_hits[10];

  task automatic test_random_pushes(input int count);
    stage_t s;
    int code;
    int kind;
    $display("test: %0d random pushes", count);
    seq_ready_pct   = 70;
    seq_latency_min = 1;
    seq_latency_max = 30;
    for (int i = 0; i < count; i++) begin
      s = legal_stage($urandom_range(0, 2));
      kind = $urandom_range(0, 11);
      s = mutate(s, kind);
      if (kind > 8 && $urandom_range(0, 1) == 1) begin
        s = mutate(s, $urandom_range(5, 8));
      end
      write_stage(s);
      push_checked(-1, code);
      code_hits[code]++;
      if (code >= 3) begin
        clear_errors();
      end
      if ($urandom_range(0, 3) == 0) begin
        pop_all();
      end
    end
    wait_quiet();
    pop_all();
    for (int c = 0; c < 10; c++) begin
      $display("  check code %0d: %0d pushes", c, code_hits[c]);
      if (c != 1 && c != 2) begin
        check(code_hits[c] > 0, $sformatf("check code %0d never hit", c));
      end
    end
    write(IRQ_STATUS, 32'h3);
  endtask

  task automatic test_slots();
    stage_t s;
    int code;
    logic [31:0] data;
    $display("test: slot exhaustion");
    seq_hold = 1'b1;
    seq_ready_pct = 50;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      s = small_stage(16'h0200 + i);
      write_stage(s);
      push_checked(0, code);
    end
    expect_reg(STATUS, 32'h0000_0085, "STATUS with eight pending");
    s = small_stage(16'h02ff);
    write_stage(s);
    push_checked(2, code);
    expect_reg(ERR_STATUS, 32'h0, "code 2 is not malformed");
    seq_hold = 1'b0;
    idle(200);
    expect_reg(STATUS, 32'h0000_0804, "STATUS with eight records");
    push_checked(2, code);
    check_record();
    expect_reg(STATUS, 32'h0000_0700, "STATUS with seven records");
    push_checked(0, code);
    idle(100);
    expect_reg(STATUS, 32'h0000_0804, "STATUS full again");
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      check_record();
    end
    expect_reg(STATUS, 32'h0, "STATUS empty");
    expect_reg(REC_INFO, 32'h0, "REC_INFO empty");
    expect_reg(REC_SATURATED, 32'h0, "REC_SATURATED empty");
    expect_reg(REC_LAST_BEAT, 32'h0, "REC_LAST_BEAT empty");
    write(REC_POP, 32'h0);
    expect_reg(STATUS, 32'h0, "pop of nothing");
    read(IRQ_STATUS, data);
    check(data == 32'h1, "DONE after records");
    write(IRQ_STATUS, 32'h1);
    seq_ready_pct = 100;
  endtask

  task automatic test_irq();
    stage_t s;
    int code;
    $display("test: interrupts");
    write(IRQ_STATUS, 32'h3);
    expect_reg(IRQ_STATUS, 32'h0, "IRQ_STATUS clear");
    s = small_stage(16'h0300);
    write_stage(s);
    push_checked(0, code);
    wait_quiet();
    expect_reg(IRQ_STATUS, 32'h1, "DONE");
    check(!irq_done, "irq_done while disabled");
    write(IRQ_ENABLE, 32'h1);
    idle(1);
    check(irq_done && !irq_error, "irq_done while enabled");
    write(IRQ_STATUS, 32'h2);
    check(irq_done, "irq_done cleared by the other bit");
    write(IRQ_STATUS, 32'h1);
    check(!irq_done, "irq_done after W1C");
    s[S_TAG] = 32'h0001_0000;
    write_stage(s);
    push_checked(3, code);
    expect_reg(IRQ_STATUS, 32'h2, "ERROR on malformed");
    check(!irq_error, "irq_error while disabled");
    write(IRQ_ENABLE, 32'h3);
    idle(1);
    check(irq_error && !irq_done, "irq_error while enabled");
    write(IRQ_ENABLE, 32'h1);
    check(!irq_error, "irq_error after disable");
    clear_errors();
    write(IRQ_ENABLE, 32'h0);
    pop_all();
  endtask

  task automatic test_abort();
    stage_t s;
    int code;
    int pulses;
    logic [31:0] data;
    $display("test: abort");
    pulses = abort_pulses;
    write(CTRL, 32'h1);
    idle(4);
    check(abort_pulses == pulses, "abort pulse with nothing pending");
    expect_reg(ERR_STATUS, 32'h20, "idle abort");
    expect_reg(IRQ_STATUS, 32'h0, "idle abort raises no interrupt");
    expect_reg(ERR_LAYER, 32'h0, "idle abort leaves ERR_LAYER");
    s = small_stage(16'h0400);
    write_stage(s);
    push_checked(1, code);
    write(ERR_STATUS, 32'h20);

    seq_hold = 1'b1;
    seq_ready_pct = 0;
    for (int i = 0; i < 3; i++) begin
      s = small_stage(16'h0410 + i);
      write_stage(s);
      push_checked(0, code);
    end
    seq_ready_pct = 100;
    idle(3);
    seq_ready_pct = 0;
    seq_drain_min = 40;
    write(CTRL, 32'h1);
    idle(2);
    check(abort_pulses == pulses + 1, "one abort pulse");
    read(STATUS, data);
    check(data[1], "DRAINING after abort");
    push_checked(1, code);
    seq_hold = 1'b0;
    seq_ready_pct = 100;
    seq_drain_min = 0;
    wait_quiet();
    expect_reg(ERR_STATUS, 32'h20, "ABORT from record");
    expect_reg(ERR_LAYER, 32'h0005_0410, "ERR_LAYER after abort");
    expect_reg(ERR_ADDR, 32'h0, "ERR_ADDR after abort");
    expect_reg(IRQ_STATUS, 32'h3, "DONE and ERROR after abort");
    pop_all();
    clear_errors();
    expect_reg(ERR_LAYER, 32'h0, "ERR_LAYER cleared");
  endtask

  task automatic test_error_log();
    stage_t s;
    int code;
    $display("test: error log");
    seq_no_drain = 1'b1;
    seq_hold = 1'b1;
    plan_cause[16'h0501] = CAUSE_WEIGHT_CODE;
    plan_addr[16'h0501] = 32'hdead_beef;
    plan_cause[16'h0502] = CAUSE_SLVERR;
    plan_addr[16'h0502] = 32'h1234_5670;
    plan_cause[16'h0504] = CAUSE_DECERR;
    plan_addr[16'h0504] = 32'h0bad_0010;
    for (int i = 0; i < 3; i++) begin
      s = small_stage(16'h0500 + i);
      write_stage(s);
      push_checked(0, code);
    end
    s[S_MODE][1:0] = 2'd3;
    write_stage(s);
    push_checked(3, code);
    expect_reg(ERR_STATUS, 32'h01, "MALFORMED before failures");
    seq_hold = 1'b0;
    wait_quiet();
    expect_reg(ERR_STATUS, 32'h0b, "MALFORMED, WEIGHT_CODE and SLVERR");
    expect_reg(ERR_LAYER, 32'h0001_0501, "first failing layer");
    expect_reg(ERR_ADDR, 32'h0, "ERR_ADDR for a weight code");
    write(ERR_STATUS, 32'h03);
    expect_reg(ERR_STATUS, 32'h08, "SLVERR left");
    expect_reg(ERR_LAYER, 32'h0001_0501, "ERR_LAYER kept");
    write(ERR_STATUS, 32'h08);
    expect_reg(ERR_LAYER, 32'h0, "ERR_LAYER cleared");
    expect_reg(ERR_ADDR, 32'h0, "ERR_ADDR cleared");
    pop_all();
    write(IRQ_STATUS, 32'h3);

    // bus errors log their address
    s = small_stage(16'h0503);
    write_stage(s);
    push_checked(0, code);
    s = small_stage(16'h0504);
    write_stage(s);
    push_checked(0, code);
    wait_quiet();
    expect_reg(ERR_STATUS, 32'h10, "DECERR");
    expect_reg(ERR_LAYER, 32'h0004_0504, "DECERR layer");
    expect_reg(ERR_ADDR, 32'h0bad_0010, "DECERR address");
    expect_reg(IRQ_STATUS, 32'h3, "DONE and ERROR");
    clear_errors();
    pop_all();

    // a draining failure cancels the layers behind it
    seq_no_drain = 1'b0;
    seq_hold = 1'b1;
    plan_cause[16'h0511] = CAUSE_PARAM;
    for (int i = 0; i < 4; i++) begin
      s = small_stage(16'h0510 + i);
      write_stage(s);
      push_checked(0, code);
    end
    seq_hold = 1'b0;
    wait_quiet();
    expect_reg(ERR_STATUS, 32'h04, "PARAM");
    expect_reg(ERR_LAYER, 32'h0002_0511, "PARAM layer");
    pop_all();
    clear_errors();
    plan_cause.delete();
    plan_addr.delete();
  endtask

  task automatic test_abort_race();
    stage_t s;
    int code;
    logic [31:0] data;
    $display("test: abort meeting the last completion");
    seq_ready_pct   = 100;
    seq_latency_min = 12;
    seq_latency_max = 12;
    for (int delay = 0; delay < 24; delay++) begin
      s = small_stage(16'h0600 + delay);
      write_stage(s);
      push_checked(0, code);
      idle(delay);
      write(CTRL, 32'h1);
      wait_quiet();
      expect_reg(ERR_STATUS, 32'h20, $sformatf("abort after %0d cycles", delay));
      expect_reg(STATUS, 32'h0000_0100, "one record after abort");
      pop_all();
      clear_errors();
    end
    seq_latency_min = 1;
    seq_latency_max = 30;
    read(STATUS, data);
    check(data == 0, "quiet after abort sweep");
  endtask

  task automatic test_reset_mid_push();
    stage_t s;
    logic [31:0] rdata;
    bit err;
    int waits;
    int code;
    $display("test: reset during a push");
    s = small_stage(16'h0700);
    write_stage(s);
    seq_hold = 1'b1;
    push_checked(0, code);
    apb.psel = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite = 1'b1;
    apb.paddr = PUSH;
    apb.pwdata = 32'h1;
    apb.pstrb = 4'hf;
    @(negedge clk);
    apb.penable = 1'b1;
    idle(5);
    check(!apb.pready, "push finished early");
    rst_n = 1'b0;
    @(negedge clk);
    check(!apb.pready, "pready in reset");
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    do_reset(3);
    seq_hold = 1'b0;

    // reset landing on the access phase of a read
    apb.psel = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    apb.paddr = ID;
    @(negedge clk);
    apb.penable = 1'b1;
    rst_n = 1'b0;
    #0.1;
    check(!apb.pready, "pready with reset asserted in the access phase");
    @(negedge clk);
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    do_reset(2);

    // first cycle after reset
    apb_xfer(1'b0, ID, '0, '0, rdata, err, waits);
    check(rdata == 32'h4757_0100 && !err && waits == 0, "read in the first cycle after reset");
    expect_reg(STATUS, 32'h0, "STATUS after reset");
    expect_reg(D_IN_BASE, 32'h0, "staging after reset");
    expect_reg(ERR_CHECK, 32'h0, "ERR_CHECK after reset");
    expect_reg(REC_INFO, 32'h0, "no record after reset");

    // a push in the first cycle after reset
    do_reset(2);
    s = small_stage(16'h0701);
    apb_xfer(1'b1, PUSH, 32'h1, 4'hf, rdata, err, waits);
    check(err && waits <= PUSH_WAIT_MAX, "push of reset staging");
    expect_reg(ERR_CHECK, 32'h4, "reset staging is refused with code 4");
    clear_errors();
    write_stage(s);
    push_checked(0, code);
    wait_quiet();
    check_record();
  endtask

  initial begin
    errors = 0;
    push_waits_max = 0;
    tb_cycle = 0;
    abort_pulses = 0;
    seq_drain_min = 0;
    race_same = 0;
    race_late = 0;
    done_count = 0;
    next_layer = 0;
    seq_ready_pct = 100;
    seq_latency_min = 1;
    seq_latency_max = 20;
    seq_hold = 1'b0;
    seq_no_drain = 1'b0;
    rst_n = 1'b0;
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    apb.paddr = '0;
    apb.pwdata = '0;
    apb.pstrb = '0;
    apb.pprot = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    test_reset_values();
    test_register_access();
    test_check_codes();
    test_slots();
    test_irq();
    test_abort();
    test_error_log();
    test_abort_race();
    test_random_pushes(1500);
    test_reset_mid_push();

    idle(10);
    check(expect_desc.size() == 0, "descriptors never taken");
    check(expect_record.size() == 0, "records never read");
    $display("longest push: %0d wait states", push_waits_max);
    $display("abort races: %0d with the last record, %0d one cycle behind it", race_same,
             race_late);
    check(race_same > 0 && race_late > 0, "abort race not reached");
    if (errors == 0) begin
      $display("PASS tb_gw_csr: %0d records, %0d cycles", done_count, tb_cycle);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_gw_csr: %0d errors", errors);
    end
  end

  initial begin
    #2000000;
    $display("FAIL tb_gw_csr: watchdog");
    $fatal(1);
  end

endmodule
