  localparam int COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int RING = 2 * QUEUE_DEPTH;
  localparam int PTR_W = $clog2(RING) + 1;
  localparam int CHECK_W = 4;
  localparam int CAUSE_W = $bits(cause_e);
`ifdef FORMAL
  // Four tag bits are enough to tell apart every push held in the eight slots at once.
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
  assign check_tag = TAG_W'(pick.check_tag);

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
      bus_state <= BUS_IDLE;
      apb.paddr <= '0;
      apb.pwrite <= 1'b0;
      apb.pwdata <= '0;
    end else begin
      case (bus_state)
        BUS_IDLE: begin
          if (pick.apb_go) begin
            bus_state <= BUS_SETUP;
            apb.paddr <= target;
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

  logic desc_take;

  assign desc_take = desc.desc_valid && desc.desc_ready;

  // abstract sequencer, which answers everything it took, in the order taken, unless the
  // harness brings the sequencer's own units
`ifndef GW_FV_SEQ_UNITS
  logic [QUEUE_DEPTH-1:0][LAYER_W-1:0] held_layer;
  logic [LAYER_W:0] held_head;
  logic [LAYER_W:0] held_tail;

  assign desc.desc_ready = pick.desc_ready;
  assign desc.done_valid = (held_head != held_tail) && pick.done_go;
  assign desc.draining = pick.draining;
  assign desc.idle = (held_head == held_tail);

  always_comb begin
    desc.done = '0;
    desc.done.layer = held_layer[held_head[LAYER_W-1:0]];
    desc.done.cause = pick_cause(pick.done_cause);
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
`endif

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
  assign desc_count = dut.u_queue.desc_count;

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
  fv_desc_t stalled_desc;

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
