module gw_seq_track
  import gw_pkg::*;
  import gw_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [31:0] cycle,

    // layers taken from the queue
    // layers in flight are told apart by the low bits of their number
    /* verilator lint_off UNUSEDSIGNAL */
    input logic pop,
    input logic pop_cancel,
    input logic [LAYER_W-1:0] pop_layer,
    input logic [LAYER_W-1:0] next_layer,
    input logic desc_valid,
    input logic [PLANS-1:0] alloc,
    input logic plan_busy,
    output logic pop_enable,
    output logic take,
    output logic release_valid,
    output logic [PLAN_W-1:0] release_plan,

    // progress
    input logic layer_complete,
    input logic [PLAN_W-1:0] layer_complete_plan,
    input logic beat_valid,
    input logic [LAYER_W-1:0] beat_layer,
    input logic sat_valid,
    input logic [LAYER_W-1:0] sat_layer,
    input logic [OUT_CH_W-1:0] sat_count,

    // errors
    input logic abort,
    input logic dma_err_valid,
    input logic [LAYER_W-1:0] dma_err_layer,
    input axi_resp_e dma_err_resp,
    input logic [ADDR_W-1:0] dma_err_addr,
    input logic wgt_err_valid,
    input logic [LAYER_W-1:0] wgt_err_layer,
    input logic param_err_valid,
    input logic [LAYER_W-1:0] param_err_layer,
    input logic write_err_valid,
    input logic [LAYER_W-1:0] write_err_layer,
    /* verilator lint_on UNUSEDSIGNAL */

    // drain
    input logic rd_idle,
    input logic wr_idle,
    input logic quiet,
    output logic [QUEUE_DEPTH-1:0] squash,
    output logic flush,
    output logic draining,
    output logic idle,

    // records
    output logic  done_valid,
    output done_t done
);

  typedef enum logic [2:0] {
    T_RUN,
    T_DRAIN,
    T_RECORD,
    T_TAKE,
    T_FLUSH
  } state_e;

  state_e state;
  logic [LAYER_W-1:0] head;
  logic [PLAN_W-1:0] head_plan;

  // per layer in flight
  logic [PLANS-1:0][31:0] start_cycle;
  logic [PLANS-1:0][31:0] busy;
  logic [PLANS-1:0][31:0] first_beat;
  logic [PLANS-1:0][31:0] last_beat;
  logic [PLANS-1:0][31:0] saturated;
  logic [PLANS-1:0] complete;
  cause_e [PLANS-1:0] cause;
  logic [PLANS-1:0][ADDR_W-1:0] err_addr;

  // oldest failing layer
  logic fail_valid;
  logic [LAYER_W-1:0] fail_layer;
  logic [LAYER_W-1:0] fail_age;
  logic abort_pending;
  logic abort_first;
  logic [LAYER_W-1:0] failed;

  logic send_ok;
  logic send_drain;
  logic [PLAN_W-1:0] abort_plan;
  logic abort_held;
  logic [QUIET_W-1:0] quiet_count;

  assign head_plan = head[PLAN_W-1:0];

  always_comb begin
    fail_valid = 1'b0;
    fail_layer = '0;
    fail_age   = '1;
    for (int a = 0; a < PLANS; a++) begin
      logic [LAYER_W-1:0] id;
      id = head + LAYER_W'(a);
      if (!fail_valid && alloc[id[PLAN_W-1:0]] && cause[id[PLAN_W-1:0]] != CAUSE_OK) begin
        fail_valid = 1'b1;
        fail_layer = id;
        fail_age   = LAYER_W'(a);
      end
    end
  end

  assign send_ok = alloc[head_plan] && complete[head_plan] && cause[head_plan] == CAUSE_OK
      && (state == T_RUN || state == T_DRAIN);
  assign send_drain = (state == T_RECORD) && alloc[head_plan];
  assign release_valid = send_ok || send_drain;
  assign release_plan = head_plan;
  assign take = (state == T_TAKE);
  assign pop_enable = (state == T_RUN) && !abort && !fail_valid;
  assign flush = (state == T_FLUSH);
  assign draining = (state == T_DRAIN || state == T_RECORD || state == T_TAKE);
  assign idle = (state == T_RUN) && (alloc == '0) && !plan_busy;

  // an abort that meets the OK record of the head is charged to the next layer, if one is held
  assign abort_plan = send_ok ? head_plan + 1'b1 : head_plan;
  assign abort_held = alloc[abort_plan];

  // counts and causes of each layer
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      complete <= '0;
      cause <= '{default: CAUSE_OK};
    end else begin
      if (pop && !pop_cancel) begin
        start_cycle[pop_layer[PLAN_W-1:0]] <= cycle;
        busy[pop_layer[PLAN_W-1:0]] <= '0;
        first_beat[pop_layer[PLAN_W-1:0]] <= '0;
        last_beat[pop_layer[PLAN_W-1:0]] <= '0;
        saturated[pop_layer[PLAN_W-1:0]] <= '0;
        complete[pop_layer[PLAN_W-1:0]] <= 1'b0;
        cause[pop_layer[PLAN_W-1:0]] <= (abort && !alloc[head_plan]) ? CAUSE_ABORT : CAUSE_OK;
        err_addr[pop_layer[PLAN_W-1:0]] <= '0;
      end

      if (beat_valid) begin
        busy[beat_layer[PLAN_W-1:0]] <= busy[beat_layer[PLAN_W-1:0]] + 1'b1;
        last_beat[beat_layer[PLAN_W-1:0]] <= cycle;
        if (busy[beat_layer[PLAN_W-1:0]] == '0) begin
          first_beat[beat_layer[PLAN_W-1:0]] <= cycle;
        end
      end

      if (sat_valid) begin
        saturated[sat_layer[PLAN_W-1:0]] <= saturated[sat_layer[PLAN_W-1:0]] + 32'(sat_count);
      end

      if (layer_complete) begin
        complete[layer_complete_plan] <= 1'b1;
      end

      // first error of each layer
      if (param_err_valid && alloc[param_err_layer[PLAN_W-1:0]]
          && cause[param_err_layer[PLAN_W-1:0]] == CAUSE_OK) begin
        cause[param_err_layer[PLAN_W-1:0]] <= CAUSE_PARAM;
      end
      if (wgt_err_valid && alloc[wgt_err_layer[PLAN_W-1:0]]
          && cause[wgt_err_layer[PLAN_W-1:0]] == CAUSE_OK) begin
        cause[wgt_err_layer[PLAN_W-1:0]] <= CAUSE_WEIGHT_CODE;
      end
      if (dma_err_valid && alloc[dma_err_layer[PLAN_W-1:0]]
          && cause[dma_err_layer[PLAN_W-1:0]] == CAUSE_OK) begin
        cause[dma_err_layer[PLAN_W-1:0]] <= (dma_err_resp == RESP_DECERR) ? CAUSE_DECERR :
            CAUSE_SLVERR;
        err_addr[dma_err_layer[PLAN_W-1:0]] <= dma_err_addr;
      end
      // a bad write response whose burst report has not been seen yet
      if (write_err_valid && !dma_err_valid && alloc[write_err_layer[PLAN_W-1:0]]
          && cause[write_err_layer[PLAN_W-1:0]] == CAUSE_OK) begin
        cause[write_err_layer[PLAN_W-1:0]] <= CAUSE_SLVERR;
      end
      if (abort && abort_held && cause[abort_plan] == CAUSE_OK) begin
        cause[abort_plan] <= CAUSE_ABORT;
      end

      if (release_valid) begin
        complete[head_plan] <= 1'b0;
      end
    end
  end

  // squash the failing layer and every later one
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      squash <= '0;
    end else if (fail_valid) begin
      for (int a = 0; a < QUEUE_DEPTH; a++) begin
        if (LAYER_W'(a) >= fail_age) begin
          squash[head+LAYER_W'(a)] <= 1'b1;
        end
      end
    end
  end

  // compute pipeline quiet
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      quiet_count <= '0;
    end else if (!quiet || beat_valid) begin
      quiet_count <= '0;
    end else if (quiet_count != QUIET_W'(PIPE_QUIET)) begin
      quiet_count <= quiet_count + 1'b1;
    end
  end

  // drain sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= T_RUN;
      head <= '0;
      abort_pending <= 1'b0;
      abort_first <= 1'b0;
      done_valid <= 1'b0;
      failed <= '0;
    end else begin
      done_valid <= 1'b0;
      if (release_valid) begin
        head <= head + 1'b1;
      end

      case (state)
        T_RUN: begin
          // an abort that finds no layer held or queued met the last record and is dropped
          if (abort && !abort_held && !pop) begin
            if (desc_valid) begin
              abort_pending <= 1'b1;
              state <= T_DRAIN;
            end
          end else if (abort || fail_valid) begin
            state <= T_DRAIN;
          end
        end

        T_DRAIN: begin
          if ((abort_pending || (fail_valid && fail_layer == head)) && rd_idle && wr_idle
              && quiet && quiet_count == QUIET_W'(PIPE_QUIET) && !plan_busy) begin
            failed <= abort_pending ? head - 1'b1 : head;
            state  <= T_RECORD;
          end
        end

        T_RECORD: begin
          if (!alloc[head_plan]) begin
            abort_first <= abort_pending;
            state <= T_TAKE;
          end
        end

        T_TAKE: begin
          if (pop) begin
            abort_first <= 1'b0;
          end else if (!desc_valid) begin
            state <= T_FLUSH;
          end
        end

        T_FLUSH: begin
          head <= next_layer;
          abort_pending <= 1'b0;
          state <= T_RUN;
        end

        default: state <= T_RUN;
      endcase

      // records, one a cycle in push order
      if (release_valid) begin
        done_valid <= 1'b1;
        done.layer <= head;
        done.cause <= send_ok ? CAUSE_OK : (head == failed) ? cause[head_plan] : CAUSE_CANCELLED;
        done.err_addr <= (send_drain && head == failed) ? err_addr[head_plan] : '0;
        done.saturated <= saturated[head_plan];
        done.active_cycles <= cycle - start_cycle[head_plan];
        done.busy_cycles <= busy[head_plan];
        done.first_beat <= first_beat[head_plan];
        done.last_beat <= last_beat[head_plan];
      end else if (take && pop) begin
        done_valid <= 1'b1;
        done.layer <= pop_layer;
        done.cause <= abort_first ? CAUSE_ABORT : CAUSE_CANCELLED;
        done.err_addr <= '0;
        done.saturated <= '0;
        done.active_cycles <= '0;
        done.busy_cycles <= '0;
        done.first_beat <= '0;
        done.last_beat <= '0;
      end
    end
  end

endmodule
