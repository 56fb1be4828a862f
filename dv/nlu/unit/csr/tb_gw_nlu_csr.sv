module tb_gw_nlu_csr;
  import gw_pkg::*;
  import gw_nlu_pkg::*;

  // register offsets
  localparam logic [11:0] ID = 12'h000;
  localparam logic [11:0] CTRL = 12'h004;
  localparam logic [11:0] STATUS = 12'h008;
  localparam logic [11:0] IRQ_STATUS = 12'h00c;
  localparam logic [11:0] IRQ_ENABLE = 12'h010;
  localparam logic [11:0] ERR_STATUS = 12'h014;
  localparam logic [11:0] ERR_DESC = 12'h018;
  localparam logic [11:0] ERR_ADDR = 12'h01c;
  localparam logic [11:0] ERR_CHECK = 12'h020;
  localparam logic [11:0] CYCLE = 12'h024;
  localparam logic [11:0] D_IN_BASE = 12'h040;
  localparam logic [11:0] D_TAG = 12'h06c;
  localparam logic [11:0] PUSH = 12'h070;
  localparam logic [11:0] REC_INFO = 12'h080;
  localparam logic [11:0] REC_SATURATED = 12'h084;
  localparam logic [11:0] REC_CYCLES = 12'h088;
  localparam logic [11:0] REC_POP = 12'h08c;
  localparam int REG_SPAN = 12'h090;

  localparam logic [31:0] ID_VALUE = 32'h4757_2100;

  // staging word order, as in D_IN_BASE to D_TAG
  localparam int S_IN_BASE = 0;
  localparam int S_OUT_BASE = 1;
  localparam int S_IN_ROW = 2;
  localparam int S_IN_CH = 3;
  localparam int S_OUT_ROW = 4;
  localparam int S_OUT_CH = 5;
  localparam int S_SHAPE = 6;
  localparam int S_CHANNELS = 7;
  localparam int S_FUNC = 8;
  localparam int S_SCALE = 9;
  localparam int S_OUT_ZERO = 10;
  localparam int S_TAG = 11;
  localparam int STAGE_WORDS = 12;

  // defined bits of the staging words with fields
  localparam logic [31:0] SHAPE_USED = 32'h0000_03ff | 32'h03ff_0000;
  localparam logic [31:0] CHANNELS_USED = 32'h0000_07ff;
  localparam logic [31:0] FUNC_USED = 32'h0000_0007 | 32'h0000_0010 | 32'h0000_1f00 | 32'h00ff_0000;
  localparam logic [31:0] SCALE_USED = 32'h0000_ffff | 32'h003f_0000;
  localparam logic [31:0] OUT_ZERO_USED = 32'h0000_ffff;
  localparam logic [31:0] TAG_USED = 32'h0000_ffff;

  localparam int PUSH_WAIT_MAX = 64;
  localparam longint TOP = 64'h1_0000_0000;
  localparam int CODES = 10;

  typedef logic [31:0] stage_t[STAGE_WORDS];

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    cause_e cause;
    logic [31:0] saturated;
    logic [31:0] cycles;
  } expect_record_t;

  logic clk;
  logic rst_n;
  logic irq_done;
  logic irq_error;
  longint tb_cycle;
  int errors;
  int push_waits_max;

  gw_apb_if apb ();
  gw_nlu_desc_if desc ();

  gw_nlu_csr u_dut (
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

  // edges seen by the monitor: a write taking effect, a record written, draining
  longint write_edge[int];
  longint record_edges[$];
  bit draining_at[longint];

  always @(posedge clk) begin
    if (rst_n) begin
      if (apb.psel && apb.penable && apb.pready && apb.pwrite) begin
        write_edge[int'({apb.paddr[11:2], 2'b00})] = tb_cycle;
      end
      if (desc.done_valid) begin
        record_edges.push_back(tb_cycle);
      end
      draining_at[tb_cycle] = desc.draining;
    end
  end


  // reference push checks and range ends
  function automatic int model_check(input stage_t s, input bit blocked, input int slots,
                                     output nlu_desc_t d);
    longint w, h, c, fn, q, m, k, zy, b;
    longint in_last, out_last;
    bit out16, in_place, overlap;
    w = longint'(s[S_SHAPE][9:0]);
    h = longint'(s[S_SHAPE][25:16]);
    c = longint'(s[S_CHANNELS][10:0]);
    fn = longint'(s[S_FUNC][2:0]);
    out16 = s[S_FUNC][4];
    q = longint'(s[S_FUNC][12:8]);
    m = longint'(s[S_SCALE][15:0]);
    k = longint'(s[S_SCALE][21:16]);
    zy = longint'($signed(s[S_OUT_ZERO][15:0]));
    b = out16 ? 2 : 1;
    in_last = longint'(s[S_IN_BASE]) + (c - 1) * longint'(s[S_IN_CH]) +
        (h - 1) * longint'(s[S_IN_ROW]) + w - 1;
    out_last = longint'(s[S_OUT_BASE]) + (c - 1) * longint'(s[S_OUT_CH]) +
        (h - 1) * longint'(s[S_OUT_ROW]) + b * w - 1;

    d = '0;
    d.tag = s[S_TAG][15:0];
    d.func = nlu_func_e'(s[S_FUNC][1:0]);
    d.out16 = out16;
    d.q = s[S_FUNC][11:8];
    d.zx = s[S_FUNC][23:16];
    d.zy = s[S_OUT_ZERO][15:0];
    d.m = s[S_SCALE][15:0];
    d.k = s[S_SCALE][20:16];
    d.in_base = s[S_IN_BASE];
    d.out_base = s[S_OUT_BASE];
    d.in_row_pitch = s[S_IN_ROW];
    d.in_ch_pitch = s[S_IN_CH];
    d.out_row_pitch = s[S_OUT_ROW];
    d.out_ch_pitch = s[S_OUT_CH];
    d.width = MAP_W'(w);
    d.height = MAP_W'(h);
    d.channels = CH_W'(c);
    d.in_last = 32'(in_last);
    d.out_last = 32'(out_last);

    if (blocked) return 1;
    if (slots >= QUEUE_DEPTH) return 2;
    if ((s[S_SHAPE] & ~SHAPE_USED) != 0 || (s[S_CHANNELS] & ~CHANNELS_USED) != 0 ||
        (s[S_FUNC] & ~FUNC_USED) != 0 || (s[S_SCALE] & ~SCALE_USED) != 0 ||
        (s[S_OUT_ZERO] & ~OUT_ZERO_USED) != 0 || (s[S_TAG] & ~TAG_USED) != 0)
      return 3;
    if (fn >= 4) return 4;
    if (w == 0 || w > 512 || h == 0 || h > 512 || c == 0 || c > 1024) return 5;
    if (m == 0 || k > 31 || q > 15) return 6;
    if (!out16 && (zy < -128 || zy > 127)) return 7;
    if (in_last >= TOP || out_last >= TOP) return 8;
    in_place = (s[S_IN_BASE] == s[S_OUT_BASE]) && (s[S_IN_ROW] == s[S_OUT_ROW]) &&
        (s[S_IN_CH] == s[S_OUT_CH]) && !out16;
    overlap = (longint'(s[S_OUT_BASE]) <= in_last) && (longint'(s[S_IN_BASE]) <= out_last);
    if (overlap && !in_place) return 9;
    return 0;
  endfunction

  // stand-in sequencer
  int seq_ready_pct;
  int seq_latency_min;
  int seq_latency_max;
  bit seq_hold;
  bit seq_no_drain;
  bit seq_force_draining;
  longint seq_emit_at;
  cause_e plan_cause[int];
  logic [31:0] plan_addr[int];
  nlu_desc_t held[$];
  bit held_started[$];
  longint held_due[$];
  nlu_desc_t expect_desc[$];
  expect_record_t expect_record[$];
  bit drain;
  bit drain_abort;
  bit fail_next;
  cause_e fail_cause;
  int drain_wait;
  int abort_pulses;
  int seq_drain_min;
  int done_count;

  task automatic emit(input nlu_desc_t d, input cause_e cause);
    nlu_done_t done;
    expect_record_t record;
    done.layer = d.layer;
    done.cause = cause;
    done.err_addr = plan_addr.exists(int'(d.tag)) ? plan_addr[int'(d.tag)] : $urandom;
    done.saturated = (cause == CAUSE_CANCELLED) ? 32'd0 : $urandom;
    done.cycles = $urandom;
    desc.done <= done;
    desc.done_valid <= 1'b1;
    record.tag = d.tag;
    record.cause = cause;
    record.saturated = done.saturated;
    record.cycles = done.cycles;
    expect_record.push_back(record);
    done_count++;
  endtask

  function automatic cause_e planned(input nlu_desc_t d);
    return plan_cause.exists(int'(d.tag)) ? plan_cause[int'(d.tag)] : CAUSE_OK;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      held.delete();
      held_started.delete();
      held_due.delete();
      drain = 1'b0;
      drain_abort = 1'b0;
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
        if (held.size() != 0 || desc.desc_valid) begin
          if (!drain) begin
            drain_wait = $urandom_range(seq_drain_min, seq_drain_min + 10);
          end
          drain = 1'b1;
          drain_abort = 1'b1;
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
        held_started.push_back(!drain);
        held_due.push_back(tb_cycle + longint'($urandom_range(seq_latency_min, seq_latency_max)));
      end
      desc.desc_ready <= drain || ($urandom_range(0, 99) < seq_ready_pct);

      if (drain) begin
        // the failing descriptor keeps its cause, started ones are aborted, the rest cancelled
        if (drain_wait > 0) begin
          drain_wait--;
        end else if (held.size() != 0) begin
          cause_e cause;
          if (fail_next) begin
            cause = fail_cause;
          end else if (drain_abort && held_started[0]) begin
            cause = (planned(held[0]) != CAUSE_OK) ? planned(held[0]) : CAUSE_ABORT;
          end else begin
            cause = CAUSE_CANCELLED;
          end
          emit(held[0], cause);
          fail_next = 1'b0;
          void'(held.pop_front());
          void'(held_started.pop_front());
          void'(held_due.pop_front());
        end else if (!desc.desc_valid) begin
          drain = 1'b0;
          drain_abort = 1'b0;
          fail_next = 1'b0;
        end
      end else if (seq_emit_at >= 0) begin
        if (tb_cycle == seq_emit_at && held.size() != 0) begin
          emit(held[0], planned(held[0]));
          void'(held.pop_front());
          void'(held_started.pop_front());
          void'(held_due.pop_front());
        end
      end else if (!seq_hold && held.size() != 0 && tb_cycle >= held_due[0]) begin
        cause_e cause;
        cause = planned(held[0]);
        if (cause == CAUSE_OK || seq_no_drain) begin
          emit(held[0], cause);
          void'(held.pop_front());
          void'(held_started.pop_front());
          void'(held_due.pop_front());
        end else begin
          drain = 1'b1;
          fail_next = 1'b1;
          fail_cause = cause;
          drain_wait = $urandom_range(seq_drain_min, seq_drain_min + 10);
        end
      end
      desc.draining <= drain || seq_force_draining;
      desc.idle <= (held.size() == 0);
    end
  end

  `include "gw_csr_tb_stage.svh"

  // push the staged descriptor and check the answer against the model
  task automatic push_checked(input int expect_code = -1, output int code);
    nlu_desc_t d;
    int slots;
    bit blocked;
    bit refused;
    int waits;
    logic [31:0] data;
    logic [31:0] err_before;
    logic [31:0] irq_before;
    int records_before;
    status_slots(slots, blocked);
    read(ERR_STATUS, err_before);
    read(IRQ_STATUS, irq_before);
    records_before = done_count;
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
      check(data[0] == (code >= 3 || err_before[0]), $sformatf(
            "MALFORMED %0d after code %0d", data[0], code));
      read(IRQ_STATUS, data);
      if (code >= 3) begin
        check(data[1], $sformatf("IRQ ERROR clear after code %0d", code));
      end else if (done_count == records_before) begin
        check(data[1] == irq_before[1], $sformatf("IRQ ERROR %0d after code %0d", data[1], code));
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
    expect_reg(REC_CYCLES, e.cycles, "REC_CYCLES");
    write(REC_POP, $urandom);
  endtask

  // a legal descriptor with its tensors in separate regions
  function automatic stage_t legal_stage();
    stage_t s;
    int w, h, c, irp, orp, b;
    bit out16;
    w = $urandom_range(1, 512);
    h = $urandom_range(1, 512);
    c = $urandom_range(1, 1024);
    out16 = 1'($urandom_range(0, 1));
    b = out16 ? 2 : 1;
    irp = w + $urandom_range(0, 64);
    orp = b * w + $urandom_range(0, 64);
    s[S_IN_BASE] = $urandom_range(0, 32'h0fff_ffff);
    s[S_IN_ROW] = irp;
    s[S_IN_CH] = irp * h + $urandom_range(0, 256);
    s[S_OUT_BASE] = 32'h8000_0000 + $urandom_range(0, 32'h0fff_ffff);
    s[S_OUT_ROW] = orp;
    s[S_OUT_CH] = orp * h + $urandom_range(0, 256);
    s[S_SHAPE] = {6'd0, 10'(h), 6'd0, 10'(w)};
    s[S_CHANNELS] = {21'd0, 11'(c)};
    s[S_FUNC] = {
      8'd0,
      8'($urandom),
      3'd0,
      5'($urandom_range(0, 15)),
      3'd0,
      out16,
      1'b0,
      3'($urandom_range(0, 3))
    };
    s[S_SCALE] = {10'd0, 6'($urandom_range(0, 31)), 16'($urandom_range(1, 65535))};
    s[S_OUT_ZERO] = {16'd0, out16 ? 16'($urandom) : 16'($signed(8'($urandom)))};
    s[S_TAG] = {16'd0, 16'($urandom)};
    return s;
  endfunction

  function automatic stage_t small_stage(input int tag);
    stage_t s;
    s = legal_stage();
    s[S_SHAPE] = {6'd0, 10'd4, 6'd0, 10'd8};
    s[S_CHANNELS] = 32'd3;
    s[S_FUNC] = 32'h0000_0f00;
    s[S_SCALE] = 32'h0004_0100;
    s[S_OUT_ZERO] = 32'h0;
    s[S_IN_ROW] = 8;
    s[S_IN_CH] = 32;
    s[S_OUT_ROW] = 8;
    s[S_OUT_CH] = 32;
    s[S_TAG] = 32'(tag[15:0]);
    return s;
  endfunction

  // span of each range, for edge placement
  function automatic void spans(input stage_t s, output longint in_len, output longint out_len);
    nlu_desc_t d;
    void'(model_check(s, 1'b0, 0, d));
    in_len  = longint'(d.in_last) - longint'(d.in_base) + 1;
    out_len = longint'(d.out_last) - longint'(d.out_base) + 1;
  endfunction

  function automatic stage_t mutate(input stage_t base, input int kind);
    stage_t s;
    longint in_len, out_len;
    int which;
    int edge_offset;
    s = base;
    spans(s, in_len, out_len);
    edge_offset = $urandom_range(0, 2) - 1;
    case (kind)
      1: begin
        which = $urandom_range(0, 5);
        case (which)
          0: s[S_SHAPE] |= ~SHAPE_USED & (32'h1 << $urandom_range(10, 31));
          1: s[S_CHANNELS] |= 32'h1 << $urandom_range(11, 31);
          2: s[S_FUNC] |= ~FUNC_USED & (32'h1 << $urandom_range(3, 31));
          3: s[S_SCALE] |= 32'h1 << $urandom_range(22, 31);
          4: s[S_OUT_ZERO] |= 32'h1 << $urandom_range(16, 31);
          default: s[S_TAG] |= 32'h1 << $urandom_range(16, 31);
        endcase
      end
      2: s[S_FUNC][2:0] = 3'($urandom_range(4, 7));
      3: begin
        which = $urandom_range(0, 2);
        case (which)
          0: s[S_SHAPE][9:0] = $urandom_range(0, 1) ? 10'd0 : 10'($urandom_range(513, 1023));
          1: s[S_SHAPE][25:16] = $urandom_range(0, 1) ? 10'd0 : 10'($urandom_range(513, 1023));
          default:
          s[S_CHANNELS][10:0] = $urandom_range(0, 1) ? 11'd0 : 11'($urandom_range(1025, 2047));
        endcase
      end
      4: begin
        which = $urandom_range(0, 2);
        case (which)
          0: s[S_SCALE][15:0] = 16'd0;
          1: s[S_SCALE][21:16] = 6'($urandom_range(32, 63));
          default: s[S_FUNC][12:8] = 5'($urandom_range(16, 31));
        endcase
      end
      5: begin
        s[S_FUNC][4] = 1'b0;
        s[S_OUT_ZERO][15:0] = $urandom_range(0, 1) ? 16'($urandom_range(128, 32767)) :
            16'(-$urandom_range(129, 32768));
      end
      6: begin
        if ($urandom_range(0, 1) == 1) begin
          s[S_IN_BASE] = 32'(TOP - in_len + edge_offset);
        end else begin
          s[S_OUT_BASE] = 32'(TOP - out_len + edge_offset);
        end
      end
      7: begin
        if ($urandom_range(0, 1) == 1) begin
          s[S_OUT_BASE] = 32'(longint'(s[S_IN_BASE]) + in_len - 1 + longint'(edge_offset + 1));
        end else begin
          s[S_OUT_BASE] = 32'(longint'(s[S_IN_BASE]) - out_len + longint'(edge_offset));
        end
      end
      8: s[S_IN_ROW+$urandom_range(0, 3)] = $urandom;
      9: begin
        s[S_OUT_BASE] = s[S_IN_BASE];
        s[S_OUT_ROW]  = s[S_IN_ROW];
        s[S_OUT_CH]   = s[S_IN_CH];
        s[S_FUNC][4]  = 1'($urandom_range(0, 3) == 0);
        s[S_OUT_ZERO] = {16'd0, 16'($signed(8'($urandom)))};
        if ($urandom_range(0, 3) == 0) begin
          s[S_OUT_ROW+$urandom_range(0, 1)] += 32'($urandom_range(1, 3));
        end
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
    expect_reg(ID, ID_VALUE, "ID");
    for (int offset = 4; offset < REG_SPAN; offset += 4) begin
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

    // a read returns the value of the setup cycle
    apb.psel = 1'b1;
    apb.penable = 1'b0;
    apb.pwrite = 1'b0;
    apb.paddr = CYCLE;
    first = desc.cycle;
    @(negedge clk);
    apb.penable = 1'b1;
    check(apb.pready && apb.prdata == first, $sformatf(
          "CYCLE read %0d, the setup cycle held %0d", apb.prdata, first));
    @(negedge clk);
    apb.psel = 1'b0;
    apb.penable = 1'b0;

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
      write_strb(D_IN_BASE + 12'(4 * i), 32'h0, 4'b0000);
      expect_reg(D_IN_BASE + 12'(4 * i), 32'hff34_ff78, "no strobe");
      write(D_IN_BASE + 12'(4 * i) | 12'h3, 32'h0);
      expect_reg(D_IN_BASE + 12'(4 * i), 32'h0, "low address bits");
    end
    write(ID, 32'h0);
    write(STATUS, 32'hffff_ffff);
    write(ERR_DESC, 32'hffff_ffff);
    write(ERR_ADDR, 32'hffff_ffff);
    write(ERR_CHECK, 32'hffff_ffff);
    write(CYCLE, 32'h0);
    write(REC_INFO, 32'hffff_ffff);
    write(REC_SATURATED, 32'hffff_ffff);
    write(REC_CYCLES, 32'hffff_ffff);
    write(12'h800, 32'hffff_ffff);
    write(12'h074, 32'hffff_ffff);
    expect_reg(ID, ID_VALUE, "ID after write");
    expect_reg(STATUS, 32'h0, "STATUS after write");
    expect_reg(ERR_DESC, 32'h0, "ERR_DESC after write");
    expect_reg(ERR_ADDR, 32'h0, "ERR_ADDR after write");
    expect_reg(ERR_CHECK, 32'h0, "ERR_CHECK after write");
    expect_reg(REC_INFO, 32'h0, "REC_INFO after write");
    expect_reg(12'h800, 32'h0, "unlisted after write");
    expect_reg(12'h074, 32'h0, "unlisted after write");
    write_strb(IRQ_ENABLE, 32'h3, 4'b1110);
    expect_reg(IRQ_ENABLE, 32'h0, "IRQ_ENABLE without strobe");
    write(IRQ_ENABLE, 32'hffff_ffff);
    expect_reg(IRQ_ENABLE, 32'h3, "IRQ_ENABLE");
    write(IRQ_ENABLE, 32'h0);
    write(CTRL, 32'hffff_fffe);
    write(CTRL, 32'h1);
    expect_reg(ERR_STATUS, 32'h0, "abort with nothing pending");
    expect_reg(IRQ_STATUS, 32'h0, "abort with nothing pending");
    expect_reg(STATUS, 32'h0, "abort with nothing pending");
    check(!irq_done && !irq_error, "interrupt after register writes");
  endtask

  // W1C and WO registers act on the whole word even with partial strobes
  task automatic test_whole_word();
    stage_t s;
    int code;
    $display("test: whole-word writes");
    s = small_stage(16'h0800);
    s[S_TAG] = 32'h0001_0800;
    write_stage(s);
    push_checked(3, code);
    expect_reg(ERR_STATUS, 32'h1, "MALFORMED");
    write_strb(ERR_STATUS, 32'h1, 4'b0010);
    expect_reg(ERR_STATUS, 32'h0, "W1C with strobe 0010");
    write_strb(IRQ_STATUS, 32'h2, 4'b0000);
    expect_reg(IRQ_STATUS, 32'h0, "W1C without strobes");
    s[S_TAG] = 32'h0000_0800;
    write_stage(s);
    seq_hold = 1'b1;
    push_checked(0, code);
    idle(20);
    seq_hold = 1'b0;
    wait_quiet();
    expect_reg(STATUS, 32'h0000_0100, "one record");
    write_strb(REC_POP, 32'h0, 4'b0000);
    expect_reg(STATUS, 32'h0, "REC_POP without strobes");
    void'(expect_record.pop_front());
    write(IRQ_STATUS, 32'h3);
  endtask

  task automatic test_check_codes();
    stage_t s;
    stage_t base;
    int code;
    longint in_len, out_len;
    $display("test: check codes");

    // code 3, every reserved field
    base = small_stage(16'h0101);
    for (int word = S_SHAPE; word <= S_TAG; word++) begin
      logic [31:0] used;
      case (word)
        S_SHAPE: used = SHAPE_USED;
        S_CHANNELS: used = CHANNELS_USED;
        S_FUNC: used = FUNC_USED;
        S_SCALE: used = SCALE_USED;
        S_OUT_ZERO: used = OUT_ZERO_USED;
        default: used = TAG_USED;
      endcase
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        if (!used[bit_index]) begin
          s = base;
          s[word][bit_index] = 1'b1;
          write_stage(s);
          push_checked(3, code);
          clear_errors();
        end
      end
    end

    // code 4 beats later codes
    s = small_stage(16'h0102);
    s[S_FUNC][2:0] = 3'd4;
    s[S_SHAPE] = 32'h0;
    write_stage(s);
    push_checked(4, code);
    clear_errors();
    for (int f = 5; f < 8; f++) begin
      s[S_FUNC][2:0] = 3'(f);
      write_stage(s);
      push_checked(4, code);
      clear_errors();
    end

    // code 5 at each limit
    s = small_stage(16'h0103);
    s[S_SHAPE][9:0] = 10'd513;
    write_stage(s);
    push_checked(5, code);
    clear_errors();
    s = small_stage(16'h0103);
    s[S_SHAPE][25:16] = 10'd0;
    write_stage(s);
    push_checked(5, code);
    clear_errors();
    s = small_stage(16'h0103);
    s[S_CHANNELS] = 32'd1025;
    write_stage(s);
    push_checked(5, code);
    clear_errors();
    s = small_stage(16'h0103);
    s[S_CHANNELS] = 32'd0;
    write_stage(s);
    push_checked(5, code);
    clear_errors();

    // code 6
    s = small_stage(16'h0104);
    s[S_SCALE][15:0] = 16'd0;
    write_stage(s);
    push_checked(6, code);
    clear_errors();
    s = small_stage(16'h0104);
    s[S_SCALE][21:16] = 6'd32;
    write_stage(s);
    push_checked(6, code);
    clear_errors();
    s = small_stage(16'h0104);
    s[S_FUNC][12:8] = 5'd16;
    write_stage(s);
    push_checked(6, code);
    clear_errors();

    // code 7 only for 8-bit output
    s = small_stage(16'h0105);
    s[S_OUT_ZERO] = 32'h0000_0080;
    write_stage(s);
    push_checked(7, code);
    clear_errors();
    s[S_OUT_ZERO] = 32'h0000_ff7f;
    write_stage(s);
    push_checked(7, code);
    clear_errors();
    s[S_FUNC][4] = 1'b1;
    s[S_OUT_CH]  = 64;
    s[S_OUT_ROW] = 16;
    write_stage(s);
    push_checked(0, code);

    // largest legal tensor, then code 8 one byte past the top of the address space
    s = small_stage(16'h0106);
    s[S_SHAPE] = {6'd0, 10'd512, 6'd0, 10'd512};
    s[S_CHANNELS] = 32'd1024;
    s[S_IN_ROW] = 32'd512;
    s[S_IN_CH] = 32'd262_144;
    s[S_FUNC][4] = 1'b1;
    s[S_OUT_ROW] = 32'd1024;
    s[S_OUT_CH] = 32'd524_288;
    s[S_IN_BASE] = 32'h0;
    spans(s, in_len, out_len);
    s[S_OUT_BASE] = 32'(TOP - out_len);
    write_stage(s);
    push_checked(0, code);
    s[S_OUT_BASE] += 1;
    write_stage(s);
    push_checked(8, code);
    clear_errors();
    s[S_OUT_BASE] = 32'h8000_0000;
    s[S_IN_BASE]  = 32'(TOP - in_len + 1);
    write_stage(s);
    push_checked(8, code);
    clear_errors();
    s[S_IN_BASE] = 32'h0;
    s[S_IN_CH]   = 32'hffff_ffff;
    write_stage(s);
    push_checked(8, code);
    clear_errors();
    s[S_IN_CH]   = 32'd262_144;
    s[S_OUT_ROW] = 32'hffff_fff0;
    write_stage(s);
    push_checked(8, code);
    clear_errors();

    // code 9 at touching edges, and the exactly in-place exception
    s = small_stage(16'h0107);
    s[S_IN_BASE] = 32'h0001_0000;
    spans(s, in_len, out_len);
    s[S_OUT_BASE] = 32'(longint'(s[S_IN_BASE]) + in_len);
    write_stage(s);
    push_checked(0, code);
    s[S_OUT_BASE] -= 1;
    write_stage(s);
    push_checked(9, code);
    clear_errors();
    s[S_OUT_BASE] = 32'(longint'(s[S_IN_BASE]) - out_len);
    write_stage(s);
    push_checked(0, code);
    s[S_OUT_BASE] += 1;
    write_stage(s);
    push_checked(9, code);
    clear_errors();
    s[S_OUT_BASE] = s[S_IN_BASE];
    write_stage(s);
    push_checked(0, code);
    s[S_FUNC][4] = 1'b1;
    write_stage(s);
    push_checked(9, code);
    clear_errors();
    s[S_FUNC][4] = 1'b0;
    s[S_OUT_ROW] = s[S_IN_ROW] + 1;
    write_stage(s);
    push_checked(9, code);
    clear_errors();
    s[S_OUT_ROW] = s[S_IN_ROW];
    s[S_OUT_CH]  = s[S_IN_CH] + 1;
    write_stage(s);
    push_checked(9, code);
    clear_errors();
    wait_quiet();
    pop_all();
    write(IRQ_STATUS, 32'h3);

    // code 1 over bad fields, from ERR_STATUS, from the sequencer draining and from an abort
    s = small_stage(16'h0108);
    s[S_FUNC][2:0] = 3'd7;
    write_stage(s);
    push_checked(4, code);
    push_checked(1, code);
    expect_reg(ERR_STATUS, 32'h1, "code 1 is not malformed");
    expect_reg(IRQ_STATUS, 32'h2, "code 1 raises no interrupt");
    clear_errors();
    s = small_stage(16'h0109);
    write_stage(s);
    seq_force_draining = 1'b1;
    idle(2);
    push_checked(1, code);
    seq_force_draining = 1'b0;
    idle(2);
    expect_reg(ERR_STATUS, 32'h0, "draining sets no error bit");
    expect_reg(IRQ_STATUS, 32'h0, "draining raises no interrupt");
    push_checked(0, code);
    wait_quiet();
    pop_all();
    write(IRQ_STATUS, 32'h3);
  endtask

  // checks 1 and 2 see the state of the last wait state of the push
  task automatic test_commit_point();
    stage_t s;
    bit refused;
    int waits;
    int code;
    int hits[2];
    $display("test: state at the last wait state of a push");
    hits = '{0, 0};
    for (int delay = 0; delay < 40; delay++) begin
      nlu_desc_t d;
      longint done_edge;
      bit expect_refused;
      s = small_stage(16'h0900 + delay);
      write_stage(s);
      void'(model_check(s, 1'b0, 0, d));
      d.layer = LAYER_W'(next_layer);
      expect_desc.push_back(d);
      seq_force_draining = 1'b1;
      idle(2);
      fork
        begin
          idle(delay);
          seq_force_draining = 1'b0;
        end
        push(refused, waits);
      join
      done_edge = write_edge[int'(PUSH)];
      expect_refused = draining_at[done_edge-1];
      check(refused == expect_refused, $sformatf(
            "push with draining dropped after %0d cycles refused=%0d, expected %0d",
            delay,
            refused,
            expect_refused
            ));
      hits[expect_refused]++;
      if (!refused) begin
        next_layer++;
      end else begin
        void'(expect_desc.pop_back());
        expect_reg(ERR_CHECK, 32'd1, "ERR_CHECK after a late drain");
      end
      seq_force_draining = 1'b0;
      wait_quiet();
      pop_all();
    end
    check(hits[0] > 0 && hits[1] > 0, "commit point not straddled");
    write(IRQ_STATUS, 32'h3);
  endtask

  int code_hits[CODES];

  task automatic test_random_pushes(input int count);
    stage_t s;
    int code;
    int kind;
    $display("test: %0d random pushes", count);
    seq_ready_pct   = 70;
    seq_latency_min = 1;
    seq_latency_max = 30;
    for (int i = 0; i < count; i++) begin
      s = legal_stage();
      kind = $urandom_range(0, 12);
      s = mutate(s, kind);
      if (kind > 9 && $urandom_range(0, 1) == 1) begin
        s = mutate(s, $urandom_range(1, 9));
      end
      write_stage(s);
      push_checked(-1, code);
      code_hits[code]++;
      if (code >= 3) begin
        clear_errors();
      end
      if ($urandom_range(0, 11) == 0) begin
        pop_all();
      end
    end
    wait_quiet();
    pop_all();
    for (int c = 0; c < CODES; c++) begin
      $display("  check code %0d: %0d pushes", c, code_hits[c]);
      if (c != 1) begin
        check(code_hits[c] > 0, $sformatf("check code %0d never hit", c));
      end
    end
    write(IRQ_STATUS, 32'h3);
  endtask

  task automatic test_slots();
    stage_t s;
    int code;
    logic [31:0] data;
    $display("test: completion slots");
    seq_hold = 1'b1;
    seq_ready_pct = 50;
    for (int i = 0; i < QUEUE_DEPTH; i++) begin
      s = small_stage(16'h0200 + i);
      write_stage(s);
      push_checked(0, code);
      read(STATUS, data);
      check(data == {20'd0, 4'd0, 4'(i + 1), 1'b0, (i == QUEUE_DEPTH - 1), 1'b0, 1'b1}, $sformatf(
            "STATUS %08h with %0d pending", data, i + 1));
    end
    s = small_stage(16'h02ff);
    write_stage(s);
    push_checked(2, code);
    expect_reg(ERR_STATUS, 32'h0, "code 2 is not malformed");
    expect_reg(IRQ_STATUS, 32'h0, "code 2 raises no interrupt");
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
    expect_reg(REC_CYCLES, 32'h0, "REC_CYCLES empty");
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
    check(irq_error && !irq_done, "irq_error while enabled");
    write(IRQ_ENABLE, 32'h1);
    check(!irq_error, "irq_error after disable");
    clear_errors();
    write(IRQ_ENABLE, 32'h0);
    pop_all();

    // CANCELLED and OK records raise DONE only
    plan_cause[16'h0311] = CAUSE_CANCELLED;
    seq_no_drain = 1'b1;
    s = small_stage(16'h0311);
    write_stage(s);
    push_checked(0, code);
    wait_quiet();
    expect_reg(IRQ_STATUS, 32'h1, "DONE only for CANCELLED");
    expect_reg(ERR_STATUS, 32'h0, "no error bit for CANCELLED");
    expect_reg(ERR_DESC, 32'h0, "no log for CANCELLED");
    seq_no_drain = 1'b0;
    plan_cause.delete();
    pop_all();
    write(IRQ_STATUS, 32'h3);
  endtask

  // a set by the hardware in the cycle of a W1C clear leaves the bit set
  task automatic test_set_meets_clear();
    stage_t s;
    int code;
    int hits[3];
    logic [31:0] data;
    $display("test: set meeting a clear");
    hits = '{0, 0, 0};
    seq_no_drain = 1'b1;
    for (int delay = 0; delay < 8; delay++) begin
      longint clear_edge;
      longint set_edge;
      int order;
      plan_cause[16'h0a00+delay] = CAUSE_SLVERR;
      plan_addr[16'h0a00+delay] = 32'h0a00_0000 + delay;
      s = small_stage(16'h0a00 + delay);
      write_stage(s);
      seq_hold = 1'b1;
      push_checked(0, code);
      idle(4);
      write(ERR_STATUS, 32'h0);
      write(IRQ_STATUS, 32'h3);
      record_edges.delete();
      @(posedge clk);
      seq_emit_at = tb_cycle + 1 + delay;
      @(negedge clk);
      idle(3);
      write(IRQ_STATUS, 32'h3);
      clear_edge = write_edge[int'(IRQ_STATUS)];
      idle(10);
      seq_emit_at = -1;
      seq_hold = 1'b0;
      check(record_edges.size() == 1, "one record in the sweep");
      set_edge = record_edges[0];
      order = (set_edge < clear_edge) ? 0 : (set_edge == clear_edge) ? 1 : 2;
      hits[order]++;
      read(IRQ_STATUS, data);
      check(
          data == ((order == 0) ? 32'h0 : 32'h3), $sformatf(
          "IRQ_STATUS %08h with the record %0d cycles after the clear", data, set_edge - clear_edge
          ));
      write(ERR_STATUS, 32'h3f);
      expect_reg(ERR_STATUS, 32'h0, "clear after the sweep");
      pop_all();
      write(IRQ_STATUS, 32'h3);
    end

    // the same for ERR_STATUS, whose MALFORMED bit is set by a refused push
    for (int delay = 0; delay < 8; delay++) begin
      longint clear_edge;
      longint set_edge;
      int order;
      plan_cause[16'h0b10+delay] = CAUSE_DECERR;
      plan_addr[16'h0b10+delay] = 32'h0b00_0000 + delay;
      s = small_stage(16'h0b10 + delay);
      write_stage(s);
      seq_hold = 1'b1;
      push_checked(0, code);
      s[S_TAG] = 32'h0001_0000;
      write_stage(s);
      push_checked(3, code);
      idle(4);
      record_edges.delete();
      @(posedge clk);
      seq_emit_at = tb_cycle + 1 + delay;
      @(negedge clk);
      idle(3);
      write(ERR_STATUS, 32'h3f);
      clear_edge = write_edge[int'(ERR_STATUS)];
      idle(10);
      seq_emit_at = -1;
      seq_hold = 1'b0;
      set_edge = record_edges[0];
      order = (set_edge < clear_edge) ? 0 : (set_edge == clear_edge) ? 1 : 2;
      read(ERR_STATUS, data);
      check(
          data == ((order == 0) ? 32'h0 : 32'h10), $sformatf(
          "ERR_STATUS %08h with the record %0d cycles after the clear", data, set_edge - clear_edge
          ));
      read(ERR_DESC, data);
      check(data == ((order == 0) ? 32'h0 : {12'd0, 4'(CAUSE_DECERR), 16'h0b10 + 16'(delay)}),
            $sformatf(
            "ERR_DESC %08h with the record %0d cycles after the clear", data, set_edge - clear_edge
            ));
      read(ERR_ADDR, data);
      check(data == ((order == 0) ? 32'h0 : 32'h0b00_0000 + delay), $sformatf(
            "ERR_ADDR %08h with the record %0d cycles after the clear", data, set_edge - clear_edge
            ));
      clear_errors();
      pop_all();
    end
    check(hits[0] > 0 && hits[1] > 0 && hits[2] > 0, "set and clear not met in every order");
    seq_no_drain = 1'b0;
    plan_cause.delete();
    plan_addr.delete();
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
    expect_reg(ERR_STATUS, 32'h0, "idle abort");
    expect_reg(STATUS, 32'h0, "idle abort");
    expect_reg(IRQ_STATUS, 32'h0, "idle abort raises no interrupt");

    // three started, two queued
    seq_hold = 1'b1;
    seq_ready_pct = 100;
    for (int i = 0; i < 3; i++) begin
      s = small_stage(16'h0410 + i);
      write_stage(s);
      push_checked(0, code);
    end
    idle(3);
    seq_ready_pct = 0;
    for (int i = 3; i < 5; i++) begin
      s = small_stage(16'h0410 + i);
      write_stage(s);
      push_checked(0, code);
    end
    seq_drain_min = 40;
    write(CTRL, 32'h1);
    read(ERR_STATUS, data);
    check(data == 32'h20, $sformatf("ERR_STATUS %08h right after the abort", data));
    read(STATUS, data);
    check(data[1], "DRAINING right after the abort");
    idle(2);
    check(abort_pulses == pulses + 1, "one abort pulse");
    push_checked(1, code);
    write(ERR_STATUS, 32'h20);
    push_checked(1, code);
    seq_hold = 1'b0;
    seq_ready_pct = 100;
    seq_drain_min = 0;
    wait_quiet();
    expect_reg(ERR_STATUS, 32'h20, "ABORT from the records");
    expect_reg(ERR_DESC, 32'h0005_0410, "ERR_DESC after abort");
    expect_reg(ERR_ADDR, 32'h0, "ERR_ADDR after abort");
    expect_reg(IRQ_STATUS, 32'h3, "DONE and ERROR after abort");
    for (int i = 0; i < 5; i++) begin
      check(expect_record[i].cause == ((i < 3) ? CAUSE_ABORT : CAUSE_CANCELLED), "stand-in causes");
    end
    pop_all();
    clear_errors();
    expect_reg(ERR_DESC, 32'h0, "ERR_DESC cleared");

    // nothing started: every record is CANCELLED, so nothing is logged and ERROR stays clear
    seq_ready_pct = 0;
    for (int i = 0; i < 2; i++) begin
      s = small_stage(16'h0420 + i);
      write_stage(s);
      push_checked(0, code);
    end
    write(CTRL, 32'h1);
    wait_quiet();
    expect_reg(ERR_STATUS, 32'h20, "ABORT with every record cancelled");
    expect_reg(ERR_DESC, 32'h0, "no log with every record cancelled");
    expect_reg(IRQ_STATUS, 32'h1, "DONE only with every record cancelled");
    pop_all();
    clear_errors();
    seq_ready_pct = 100;

    // abort meeting a bus error: the failing descriptor is logged behind an ABORTED record
    seq_hold = 1'b1;
    plan_cause[16'h0431] = CAUSE_SLVERR;
    plan_addr[16'h0431] = 32'h0431_0010;
    for (int i = 0; i < 3; i++) begin
      s = small_stage(16'h0430 + i);
      write_stage(s);
      push_checked(0, code);
    end
    idle(4);
    write(CTRL, 32'h1);
    seq_hold = 1'b0;
    wait_quiet();
    check(expect_record[0].cause == CAUSE_ABORT && expect_record[1].cause == CAUSE_SLVERR,
          "stand-in causes");
    expect_reg(ERR_STATUS, 32'h28, "SLVERR and ABORT");
    expect_reg(ERR_DESC, {12'd0, 4'(CAUSE_SLVERR), 16'h0431}, "failing descriptor logged");
    expect_reg(ERR_ADDR, 32'h0431_0010, "failing address logged");
    write(ERR_STATUS, 32'h20);
    expect_reg(ERR_DESC, {12'd0, 4'(CAUSE_SLVERR), 16'h0431}, "log kept while a bit is set");
    write(ERR_STATUS, 32'h08);
    expect_reg(ERR_DESC, 32'h0, "log cleared with ERR_STATUS");
    expect_reg(ERR_ADDR, 32'h0, "address cleared with ERR_STATUS");
    plan_cause.delete();
    plan_addr.delete();
    pop_all();
    clear_errors();
  endtask

  task automatic test_error_log();
    stage_t s;
    int code;
    $display("test: error log");

    // the first failing record is logged, later ones only set their bits
    seq_no_drain = 1'b1;
    seq_hold = 1'b1;
    plan_cause[16'h0502] = CAUSE_SLVERR;
    plan_addr[16'h0502] = 32'h1234_5670;
    plan_cause[16'h0503] = CAUSE_DECERR;
    plan_addr[16'h0503] = 32'h0bad_0010;
    for (int i = 0; i < 4; i++) begin
      s = small_stage(16'h0501 + i);
      write_stage(s);
      push_checked(0, code);
    end
    s[S_FUNC][2:0] = 3'd5;
    write_stage(s);
    push_checked(4, code);
    expect_reg(ERR_STATUS, 32'h01, "MALFORMED before failures");
    seq_hold = 1'b0;
    wait_quiet();
    expect_reg(ERR_STATUS, 32'h19, "MALFORMED, SLVERR and DECERR");
    expect_reg(ERR_DESC, {12'd0, 4'(CAUSE_SLVERR), 16'h0502}, "first failing descriptor");
    expect_reg(ERR_ADDR, 32'h1234_5670, "first failing address");
    write(ERR_STATUS, 32'h11);
    expect_reg(ERR_STATUS, 32'h08, "SLVERR left");
    expect_reg(ERR_DESC, {12'd0, 4'(CAUSE_SLVERR), 16'h0502}, "ERR_DESC kept");
    write(ERR_STATUS, 32'h08);
    expect_reg(ERR_DESC, 32'h0, "ERR_DESC cleared");
    expect_reg(ERR_ADDR, 32'h0, "ERR_ADDR cleared");
    pop_all();
    write(IRQ_STATUS, 32'h3);

    // a draining failure cancels the descriptors behind it
    seq_no_drain = 1'b0;
    seq_hold = 1'b1;
    plan_cause[16'h0511] = CAUSE_DECERR;
    plan_addr[16'h0511] = 32'hfeed_0000;
    for (int i = 0; i < 4; i++) begin
      s = small_stage(16'h0510 + i);
      write_stage(s);
      push_checked(0, code);
    end
    seq_hold = 1'b0;
    wait_quiet();
    expect_reg(ERR_STATUS, 32'h10, "DECERR");
    expect_reg(ERR_DESC, {12'd0, 4'(CAUSE_DECERR), 16'h0511}, "DECERR descriptor");
    expect_reg(ERR_ADDR, 32'hfeed_0000, "DECERR address");
    expect_reg(IRQ_STATUS, 32'h3, "DONE and ERROR");
    pop_all();
    clear_errors();
    plan_cause.delete();
    plan_addr.delete();
  endtask

  // an abort write that meets the only pending descriptor's record
  task automatic test_abort_race();
    stage_t s;
    int code;
    int hits[2];
    logic [31:0] data;
    $display("test: abort meeting the last record");
    hits = '{0, 0};
    seq_ready_pct = 100;
    seq_latency_min = 12;
    seq_latency_max = 12;
    for (int delay = 0; delay < 24; delay++) begin
      longint abort_edge;
      bit live;
      s = small_stage(16'h0600 + delay);
      write_stage(s);
      record_edges.delete();
      push_checked(0, code);
      idle(delay);
      write(CTRL, 32'h1);
      abort_edge = write_edge[int'(CTRL)];
      wait_quiet();
      check(record_edges.size() == 1, "one record in the race");
      live = (record_edges[0] > abort_edge);
      hits[live]++;
      expect_reg(ERR_STATUS, live ? 32'h20 : 32'h0, $sformatf(
                 "abort %0d cycles before the record", record_edges[0] - abort_edge));
      expect_reg(STATUS, 32'h0000_0100, "one record after the race");
      pop_all();
      clear_errors();
    end
    check(hits[0] > 0 && hits[1] > 0, "abort race not straddled");
    seq_latency_min = 1;
    seq_latency_max = 30;
    read(STATUS, data);
    check(data == 0, "quiet after the abort sweep");
  endtask

  task automatic test_reset_mid_push();
    stage_t s;
    logic [31:0] rdata;
    bit err;
    int waits;
    int code;
    $display("test: reset");
    s = small_stage(16'h0700);
    write_stage(s);
    seq_hold = 1'b1;
    push_checked(0, code);
    write(IRQ_ENABLE, 32'h3);
    write(IRQ_STATUS, 32'h0);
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
    #0.1;
    check(!apb.pready, "pready with reset asserted");
    @(negedge clk);
    apb.psel = 1'b0;
    apb.penable = 1'b0;
    do_reset(3);
    seq_hold = 1'b0;
    check(!irq_done && !irq_error, "interrupts after reset");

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

    // a read in the first cycle after reset
    apb_xfer(1'b0, ID, '0, '0, rdata, err, waits);
    check(rdata == ID_VALUE && !err && waits == 0, "read in the first cycle after reset");
    for (int offset = 4; offset < REG_SPAN; offset += 4) begin
      if (offset != int'(CYCLE)) begin
        expect_reg(12'(offset), 32'h0, "after reset");
      end
    end

    // a write in the first cycle after reset
    do_reset(2);
    apb_xfer(1'b1, D_TAG, 32'h0000_5a5a, 4'hf, rdata, err, waits);
    check(!err && waits == 0, "write in the first cycle after reset");
    expect_reg(D_TAG, 32'h0000_5a5a, "write in the first cycle after reset");

    // a push in the first cycle after reset, refused for its zero shape
    do_reset(2);
    apb_xfer(1'b1, PUSH, 32'h1, 4'hf, rdata, err, waits);
    check(err && waits <= PUSH_WAIT_MAX, "push of reset staging");
    expect_reg(ERR_CHECK, 32'd5, "reset staging is refused with code 5");
    clear_errors();
    s = small_stage(16'h0701);
    write_stage(s);
    push_checked(0, code);
    wait_quiet();
    check_record();
    write(IRQ_ENABLE, 32'h0);
    write(IRQ_STATUS, 32'h3);
  endtask

  initial begin
    errors = 0;
    push_waits_max = 0;
    tb_cycle = 0;
    abort_pulses = 0;
    seq_drain_min = 0;
    done_count = 0;
    next_layer = 0;
    seq_ready_pct = 100;
    seq_latency_min = 1;
    seq_latency_max = 20;
    seq_hold = 1'b0;
    seq_no_drain = 1'b0;
    seq_force_draining = 1'b0;
    seq_emit_at = -1;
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
    test_whole_word();
    test_check_codes();
    test_commit_point();
    test_slots();
    test_irq();
    test_set_meets_clear();
    test_abort();
    test_error_log();
    test_abort_race();
    test_random_pushes(1500);
    test_reset_mid_push();

    idle(10);
    check(expect_desc.size() == 0, "descriptors never taken");
    check(expect_record.size() == 0, "records never read");
    $display("longest push: %0d wait states", push_waits_max);
    if (errors == 0) begin
      $display("PASS tb_gw_nlu_csr: %0d records, %0d cycles", done_count, tb_cycle);
      $finish;
    end else begin
      $fatal(1, "FAIL tb_gw_nlu_csr: %0d errors", errors);
    end
  end

  initial begin
    #4000000;
    $display("FAIL tb_gw_nlu_csr: watchdog");
    $fatal(1);
  end

endmodule
