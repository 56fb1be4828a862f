module gw_nlu_csr_fv
  import gw_pkg::*;
  import gw_nlu_pkg::*;
#(
    parameter int PICK_W = 512
) (
    input logic clk,
    input logic rst_n,
    input logic [PICK_W-1:0] pick_in
);

  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int RING = 2 * QUEUE_DEPTH;
  localparam int PTR_W = $clog2(RING) + 1;
  localparam int CHECK_W = 4;
  localparam int CAUSE_W = $bits(cause_e);
`ifdef FORMAL
  // Four tag bits are enough to tell apart every descriptor held in the eight slots at once.
  localparam int FV_TAG_W = 4;
  localparam int FV_DATA_W = 8;
`else
  localparam int FV_TAG_W = TAG_W;
  localparam int FV_DATA_W = APB_DATA_W;
`endif

  localparam logic [APB_ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_STATUS = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_D_TAG = 12'h06c;
  localparam logic [APB_ADDR_W-1:0] REG_PUSH = 12'h070;
  localparam logic [APB_ADDR_W-1:0] REG_REC_INFO = 12'h080;
  localparam logic [APB_ADDR_W-1:0] REG_REC_POP = 12'h08c;

  // free choices of the environment
  typedef struct packed {
    logic apb_go;
    logic [2:0] apb_target;
    logic apb_write;
    logic [FV_DATA_W-1:0] apb_data;
    logic check_done;
    logic [1:0] check_verdict;
    logic [FV_TAG_W-1:0] check_tag;
    logic desc_ready;
    logic done_go;
    logic [2:0] done_cause;
    logic draining;
  } pick_t;

  pick_t pick;

  always_comb begin
    pick = pick_t'(pick_in[$bits(pick_t)-1:0]);
  end

  // read by the abstract push checker
  logic check_done;
  logic [CHECK_W-1:0] check_code;
  logic [TAG_W-1:0] check_tag;

  assign check_done = pick.check_done;
  assign check_code = pick.check_verdict[1] ? (pick.check_verdict[0] ? 4'd9 : 4'd3) : 4'd0;
  assign check_tag  = TAG_W'(pick.check_tag);

  gw_apb_if apb ();
  gw_nlu_desc_if desc ();
  logic irq_done;
  logic irq_error;

  gw_nlu_csr dut (
      .clk(clk),
      .rst_n(rst_n),
      .apb(apb),
      .desc(desc),
      .irq_done(irq_done),
      .irq_error(irq_error)
  );

  // APB requester, one transfer at a time
  typedef enum logic [1:0] {
    BUS_IDLE,
    BUS_SETUP,
    BUS_ACCESS
  } bus_state_e;

  bus_state_e bus_state;
  logic [APB_ADDR_W-1:0] target;

  always_comb begin
    case (pick.apb_target)
      3'd0: target = REG_PUSH;
      3'd1: target = REG_PUSH;
      3'd2: target = REG_REC_POP;
      3'd3: target = REG_REC_INFO;
      3'd4: target = REG_STATUS;
      3'd5: target = REG_CTRL;
      3'd6: target = REG_ERR_STATUS;
      default: target = REG_D_TAG;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus_state  <= BUS_IDLE;
      apb.paddr  <= '0;
      apb.pwrite <= 1'b0;
      apb.pwdata <= '0;
    end else begin
      case (bus_state)
        BUS_IDLE: begin
          if (pick.apb_go) begin
            bus_state  <= BUS_SETUP;
            apb.paddr  <= target;
            apb.pwrite <= pick.apb_write || (target == REG_PUSH) || (target == REG_REC_POP);
            apb.pwdata <= APB_DATA_W'(pick.apb_data);
          end
        end
        BUS_SETUP: bus_state <= BUS_ACCESS;
        default: begin
          if (apb.pready) begin
            bus_state <= BUS_IDLE;
          end
        end
      endcase
    end
  end

  assign apb.psel = (bus_state != BUS_IDLE);
  assign apb.penable = (bus_state == BUS_ACCESS);
  assign apb.pstrb = '1;
  assign apb.pprot = '0;

  // abstract sequencer, which answers every descriptor it took, in the order taken
  logic [QUEUE_DEPTH-1:0][LAYER_W-1:0] held_layer;
  logic [LAYER_W:0] held_head;
  logic [LAYER_W:0] held_tail;
  logic desc_take;

  assign desc.desc_ready = pick.desc_ready;
  assign desc_take = desc.desc_valid && desc.desc_ready;
  assign desc.done_valid = (held_head != held_tail) && pick.done_go;
  assign desc.draining = pick.draining;
  assign desc.idle = (held_head == held_tail);

  always_comb begin
    desc.done = '0;
    desc.done.layer = held_layer[held_head[LAYER_W-1:0]];
    case (pick.done_cause)
      3'd1: desc.done.cause = CAUSE_SLVERR;
      3'd2: desc.done.cause = CAUSE_DECERR;
      3'd3: desc.done.cause = CAUSE_ABORT;
      3'd4: desc.done.cause = CAUSE_CANCELLED;
      default: desc.done.cause = CAUSE_OK;
    endcase
  end

  always_ff @(posedge clk) begin
    if (desc_take) begin
      held_layer[held_tail[LAYER_W-1:0]] <= desc.desc.layer;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_head <= '0;
      held_tail <= '0;
    end else begin
      if (desc_take) begin
        held_tail <= held_tail + 1'b1;
      end
      if (desc.done_valid) begin
        held_head <= held_head + 1'b1;
      end
    end
  end

  // every accepted push in order, with the cause of its record once written
  logic [RING-1:0][TAG_W-1:0] ring_tag;
  logic [RING-1:0][CAUSE_W-1:0] ring_cause;
  logic [PTR_W-1:0] push_ptr;
  logic [PTR_W-1:0] hand_ptr;
  logic [PTR_W-1:0] done_ptr;
  logic [PTR_W-1:0] pop_ptr;
  logic push_accept;
  logic [TAG_W-1:0] push_tag;
  logic record_pop;
  logic record_valid;
  logic [TAG_W-1:0] record_tag;
  logic [TAG_W-1:0] head_tag;
  cause_e head_cause;
  logic [COUNT_W-1:0] pending_count;
  logic [COUNT_W-1:0] record_count;
  logic [COUNT_W-1:0] desc_count;

  assign push_accept = dut.push_accept;
  assign push_tag = dut.staged.tag;
  assign record_pop = dut.record_pop && dut.record_valid;
  assign record_valid = dut.record_valid;
  assign record_tag = dut.record_in.tag;
  assign head_tag = dut.head.tag;
  assign head_cause = dut.head.cause;
  assign pending_count = dut.pending_count;
  assign record_count = dut.record_count;
  assign desc_count = dut.desc_count;

  always_ff @(posedge clk) begin
    if (push_accept) begin
      ring_tag[push_ptr[PTR_W-2:0]] <= push_tag;
    end
    if (desc.done_valid) begin
      ring_cause[done_ptr[PTR_W-2:0]] <= desc.done.cause;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_ptr <= '0;
      hand_ptr <= '0;
      done_ptr <= '0;
      pop_ptr  <= '0;
    end else begin
      if (push_accept) begin
        push_ptr <= push_ptr + 1'b1;
      end
      if (desc_take) begin
        hand_ptr <= hand_ptr + 1'b1;
      end
      if (desc.done_valid) begin
        done_ptr <= done_ptr + 1'b1;
      end
      if (record_pop) begin
        pop_ptr <= pop_ptr + 1'b1;
      end
    end
  end

  // descriptor held while stalled
  logic stalled;
  nlu_desc_t stalled_desc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stalled <= 1'b0;
    end else begin
      stalled <= desc.desc_valid && !desc.desc_ready;
    end
    stalled_desc <= desc.desc;
  end

  // register reads, compared with the state in the setup phase, when read data is sampled
  logic [LAYER_W:0] expect_pending;
  logic [LAYER_W:0] expect_records;
  logic [TAG_W-1:0] expect_tag;
  cause_e expect_cause;
  logic read_done;

  assign read_done = apb.psel && apb.penable && apb.pready && !apb.pwrite;

  always_ff @(posedge clk) begin
    if (bus_state == BUS_SETUP) begin
      expect_pending <= (LAYER_W + 1)'(push_ptr - done_ptr);
      expect_records <= (LAYER_W + 1)'(done_ptr - pop_ptr);
      expect_tag <= ring_tag[pop_ptr[PTR_W-2:0]];
      expect_cause <= cause_e'(ring_cause[pop_ptr[PTR_W-2:0]]);
    end
  end

  // property terms
  logic counts_ok;
  logic order_ok;
  logic handoff_ok;
  logic stable_ok;
  logic record_ok;
  logic head_ok;
  logic status_ok;
  logic info_ok;

  assign counts_ok = (32'(pending_count) + 32'(record_count) <= QUEUE_DEPTH)
      && (pending_count == COUNT_W'(push_ptr - done_ptr))
      && (record_count == COUNT_W'(done_ptr - pop_ptr))
      && (desc_count == COUNT_W'(push_ptr - hand_ptr));
  assign order_ok = (PTR_W'(push_ptr - hand_ptr) <= PTR_W'(QUEUE_DEPTH))
      && (PTR_W'(hand_ptr - done_ptr) <= PTR_W'(QUEUE_DEPTH))
      && (PTR_W'(push_ptr - pop_ptr) <= PTR_W'(QUEUE_DEPTH));
  assign handoff_ok = (hand_ptr != push_ptr) && (desc.desc.layer == LAYER_W'(hand_ptr))
      && (desc.desc.tag == ring_tag[hand_ptr[PTR_W-2:0]]);
`ifdef GW_FV_NARROW
  // only the fields that the record order depends on, to keep the unbounded proof small
  assign stable_ok = desc.desc_valid && (desc.desc.layer == stalled_desc.layer)
      && (desc.desc.tag == stalled_desc.tag);
`else
  assign stable_ok = desc.desc_valid && (desc.desc == stalled_desc);
`endif
  assign record_ok = (done_ptr != hand_ptr) && (pending_count != '0)
      && (record_tag == ring_tag[done_ptr[PTR_W-2:0]])
      && (desc.done.layer == LAYER_W'(done_ptr));
  assign head_ok = (record_valid == (done_ptr != pop_ptr)) && (!record_valid
      || (head_tag == ring_tag[pop_ptr[PTR_W-2:0]])
      && (head_cause == cause_e'(ring_cause[pop_ptr[PTR_W-2:0]])));
  assign status_ok = (apb.prdata[7:4] == 4'(expect_pending))
      && (apb.prdata[11:8] == 4'(expect_records));
  assign info_ok = (apb.prdata[31] == (expect_records != '0)) && (!apb.prdata[31]
      || (apb.prdata[TAG_W-1:0] == expect_tag)
      && (apb.prdata[TAG_W+:CAUSE_W] == expect_cause));

`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assume property (@(posedge clk) started || !rst_n);

`ifdef GW_FV_ENTRIES
  // every queue entry matches the ring of accepted pushes and every pointer pair its count
  localparam int RING_W = PTR_W - 1;
  localparam int RECORD_W = TAG_W + CAUSE_W + 2 * STAT_W;

  logic [QUEUE_DEPTH-1:0] desc_entry_ok;
  logic [QUEUE_DEPTH-1:0] pending_entry_ok;
  logic [QUEUE_DEPTH-1:0] record_entry_ok;
  logic [QUEUE_DEPTH-1:0] held_entry_ok;
  logic pointers_ok;
  logic stalled_ok;

  always_comb begin
    for (int k = 0; k < QUEUE_DEPTH; k++) begin
      logic [LAYER_W-1:0] desc_at;
      logic [LAYER_W-1:0] pending_at;
      logic [LAYER_W-1:0] record_at;
      logic [LAYER_W-1:0] held_at;
      logic [PTR_W-1:0] hand_k;
      logic [PTR_W-1:0] done_k;
      logic [PTR_W-1:0] pop_k;
      nlu_desc_t queued;
      desc_at = dut.u_desc_fifo.rd_ptr + LAYER_W'(k);
      pending_at = dut.u_pending_fifo.rd_ptr + LAYER_W'(k);
      record_at = dut.u_record_fifo.rd_ptr + LAYER_W'(k);
      held_at = held_head[LAYER_W-1:0] + LAYER_W'(k);
      hand_k = hand_ptr + PTR_W'(k);
      done_k = done_ptr + PTR_W'(k);
      pop_k = pop_ptr + PTR_W'(k);
      queued = nlu_desc_t'(dut.u_desc_fifo.entries[desc_at]);
      desc_entry_ok[k] = (k >= 32'(desc_count)) || ((queued.layer == LAYER_W'(hand_k))
          && (queued.tag == ring_tag[hand_k[RING_W-1:0]]));
      pending_entry_ok[k] = (k >= 32'(pending_count))
          || (dut.u_pending_fifo.entries[pending_at] == ring_tag[done_k[RING_W-1:0]]);
      record_entry_ok[k] = (k >= 32'(record_count))
          || (dut.u_record_fifo.entries[record_at] [RECORD_W-1-:TAG_W+CAUSE_W]
          == {ring_tag[pop_k[RING_W-1:0]], ring_cause[pop_k[RING_W-1:0]]});
      held_entry_ok[k] = (k >= 32'((LAYER_W + 1)'(held_tail - held_head)))
          || (held_layer[held_at] == LAYER_W'(done_k));
    end
  end

  assign pointers_ok = (dut.u_desc_fifo.wr_ptr == dut.u_desc_fifo.rd_ptr + LAYER_W'(desc_count))
      && (dut.u_pending_fifo.wr_ptr == dut.u_pending_fifo.rd_ptr + LAYER_W'(pending_count))
      && (dut.u_record_fifo.wr_ptr == dut.u_record_fifo.rd_ptr + LAYER_W'(record_count))
      && ((LAYER_W + 1)'(held_tail - held_head) == (LAYER_W + 1)'(hand_ptr - done_ptr))
      && (dut.next_layer == LAYER_W'(push_ptr))
      && (32'(PTR_W'(done_ptr - pop_ptr)) + 32'(PTR_W'(hand_ptr - done_ptr))
      + 32'(PTR_W'(push_ptr - hand_ptr)) == 32'(PTR_W'(push_ptr - pop_ptr)));
  assign stalled_ok = (desc_count != '0) && (stalled_desc.layer == LAYER_W'(hand_ptr))
      && (stalled_desc.tag == ring_tag[hand_ptr[RING_W-1:0]]);

  assert property (@(posedge clk) !rst_n || (desc_entry_ok == '1));
  assert property (@(posedge clk) !rst_n || (pending_entry_ok == '1));
  assert property (@(posedge clk) !rst_n || (record_entry_ok == '1));
  assert property (@(posedge clk) !rst_n || (held_entry_ok == '1));
  assert property (@(posedge clk) !rst_n || pointers_ok);
  assert property (@(posedge clk) !rst_n || !stalled || stalled_ok);
`endif

`ifdef GW_FV_REACH
  // two different descriptors pushed, handed over, completed and popped in order
  logic [TAG_W-1:0] first_tag;
  logic pops_in_order;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_tag <= '0;
      pops_in_order <= 1'b1;
    end else if (record_pop) begin
      if (pop_ptr == '0) begin
        first_tag <= head_tag;
      end
      pops_in_order <= pops_in_order && (head_tag == ring_tag[pop_ptr[PTR_W-2:0]]);
    end
  end

  cover property (@(posedge clk) rst_n && (pop_ptr == PTR_W'(2)) && pops_in_order
      && (ring_tag[1] != first_tag));
`else
  assert property (@(posedge clk) !rst_n || counts_ok);
  assert property (@(posedge clk) !rst_n || order_ok);
  assert property (@(posedge clk) !rst_n || !desc_take || handoff_ok);
  assert property (@(posedge clk) !rst_n || !stalled || stable_ok);
  assert property (@(posedge clk) !rst_n || !desc.done_valid || record_ok);
  assert property (@(posedge clk) !rst_n || head_ok);
`ifdef GW_FV_APB_READS
  assert property (@(posedge clk) !rst_n || !read_done || apb.paddr != REG_STATUS || status_ok);
  assert property (@(posedge clk) !rst_n || !read_done || apb.paddr != REG_REC_INFO || info_ok);
`endif
`endif
`else
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // traffic seen, so that a quiet run is noticed
  int pushes;
  int records;
  int info_reads;

  always_ff @(posedge clk) begin
    pushes <= pushes + 32'(push_accept);
    records <= records + 32'(record_pop);
    info_reads <= info_reads + 32'(read_done && apb.paddr == REG_REC_INFO && apb.prdata[31]);
  end

  final begin
    $display("pushes %0d, records popped %0d, records read %0d", pushes, records, info_reads);
  end

  assert property (counts_ok);
  assert property (order_ok);
  assert property (desc_take |-> handoff_ok);
  assert property (desc.done_valid |-> record_ok);
  assert property (head_ok);
  assert property (read_done && apb.paddr == REG_STATUS |-> status_ok);
  assert property (read_done && apb.paddr == REG_REC_INFO |-> info_ok);
`endif

endmodule
