module gw_nlu_seq_track
  import gw_pkg::*;
  import gw_nlu_pkg::*;
  import gw_nlu_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [STAT_W-1:0] cycle,

    // descriptors taken from the queue
    input logic pop,
    input logic pop_cancel,
    input logic [LAYER_W-1:0] pop_layer,
    input logic [LAYER_W-1:0] next_layer,
    input logic desc_valid,
    input logic [NLU_PLANS-1:0] alloc,
    input logic admit_busy,
    output logic pop_enable,
    output logic take,
    output logic release_valid,
    output logic [NLU_PLAN_W-1:0] release_plan,

    // progress
    input logic layer_complete,
    input logic [NLU_PLAN_W-1:0] layer_complete_plan,
    input logic [NLU_PLANS-1:0][STAT_W-1:0] saturated,

    // errors, charged by the low bits of the layer
    /* verilator lint_off UNUSEDSIGNAL */
    input logic abort,
    input logic dma_err_valid,
    input logic [LAYER_W-1:0] dma_err_layer,
    input axi_resp_e dma_err_resp,
    input logic [ADDR_W-1:0] dma_err_addr,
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
    output logic done_valid,
    output nlu_done_t done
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
  logic [NLU_PLAN_W-1:0] head_plan;

  // per descriptor held
  logic [NLU_PLANS-1:0][STAT_W-1:0] start_cycle;
  logic [NLU_PLANS-1:0] complete;
  cause_e [NLU_PLANS-1:0] cause;
  logic [NLU_PLANS-1:0][ADDR_W-1:0] err_addr;

  // oldest descriptor with an error, and an abort that ends every held descriptor
  logic fail_valid;
  logic [LAYER_W-1:0] fail_layer;
  logic [LAYER_W-1:0] fail_age;
  logic aborting;
  logic abort_take;
  logic failed_valid;
  logic [LAYER_W-1:0] failed;
  logic [LAYER_W-1:0] head_age;
  logic [SETTLE_W-1:0] settle;

  logic send_ok;
  logic send_drain;
  cause_e drain_cause;

  assign head_plan = head[NLU_PLAN_W-1:0];

  always_comb begin
    fail_valid = 1'b0;
    fail_layer = '0;
    fail_age   = '1;
    for (int a = 0; a < NLU_PLANS; a++) begin
      logic [LAYER_W-1:0] id;
      id = head + LAYER_W'(a);
      if (!fail_valid && alloc[id[NLU_PLAN_W-1:0]] && cause[id[NLU_PLAN_W-1:0]] != CAUSE_OK) begin
        fail_valid = 1'b1;
        fail_layer = id;
        fail_age   = LAYER_W'(a);
      end
    end
  end

  // an abort that finds nothing held and nothing queued came after the last record
  assign abort_take = abort && (alloc != '0 || desc_valid);

  assign send_ok = alloc[head_plan] && complete[head_plan] && cause[head_plan] == CAUSE_OK
      && (state == T_RUN || (state == T_DRAIN && !aborting)) && !abort_take;
  assign send_drain = (state == T_RECORD) && alloc[head_plan];
  assign release_valid = send_ok || send_drain;
  assign release_plan = head_plan;
  assign take = (state == T_TAKE);
  assign pop_enable = (state == T_RUN) && !abort && !fail_valid;
  assign flush = (state == T_FLUSH);
  assign draining = (state == T_DRAIN || state == T_RECORD || state == T_TAKE);
  assign idle = (state == T_RUN) && (alloc == '0) && !admit_busy;

  // ahead of the failing descriptor only an abort leaves anything, and behind it all is cancelled
  assign head_age = head - failed;

  always_comb begin
    if (!failed_valid) begin
      drain_cause = CAUSE_ABORT;
    end else if (head == failed) begin
      drain_cause = cause[head_plan];
    end else if (head_age[LAYER_W-1]) begin
      drain_cause = CAUSE_ABORT;
    end else begin
      drain_cause = CAUSE_CANCELLED;
    end
  end

  // start cycle and first error of each descriptor
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      complete <= '0;
      cause <= '{default: CAUSE_OK};
    end else begin
      if (pop && !pop_cancel) begin
        start_cycle[pop_layer[NLU_PLAN_W-1:0]] <= cycle;
        complete[pop_layer[NLU_PLAN_W-1:0]] <= 1'b0;
        cause[pop_layer[NLU_PLAN_W-1:0]] <= CAUSE_OK;
        err_addr[pop_layer[NLU_PLAN_W-1:0]] <= '0;
      end

      if (layer_complete) begin
        complete[layer_complete_plan] <= 1'b1;
      end

      if (dma_err_valid && alloc[dma_err_layer[NLU_PLAN_W-1:0]]
          && cause[dma_err_layer[NLU_PLAN_W-1:0]] == CAUSE_OK) begin
        cause[dma_err_layer[NLU_PLAN_W-1:0]] <= (dma_err_resp == RESP_DECERR) ? CAUSE_DECERR :
            CAUSE_SLVERR;
        err_addr[dma_err_layer[NLU_PLAN_W-1:0]] <= dma_err_addr;
      end
      // a bad write response whose burst report has not been seen yet
      if (write_err_valid && !dma_err_valid && alloc[write_err_layer[NLU_PLAN_W-1:0]]
          && cause[write_err_layer[NLU_PLAN_W-1:0]] == CAUSE_OK) begin
        cause[write_err_layer[NLU_PLAN_W-1:0]] <= CAUSE_SLVERR;
      end

      if (release_valid) begin
        complete[head_plan] <= 1'b0;
      end
    end
  end

  // squash the failing descriptor and every later one, or every descriptor on an abort
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      squash <= '0;
    end else if (aborting) begin
      squash <= '1;
    end else if (fail_valid) begin
      for (int a = 0; a < QUEUE_DEPTH; a++) begin
        if (LAYER_W'(a) >= fail_age) begin
          squash[head+LAYER_W'(a)] <= 1'b1;
        end
      end
    end
  end

  // gw_dma and this unit idle for a few cycles in a row
  always_ff @(posedge clk) begin
    if (!rst_n || !(rd_idle && wr_idle && quiet)) begin
      settle <= '0;
    end else if (settle != SETTLE_W'(SETTLE_CYCLES)) begin
      settle <= settle + 1'b1;
    end
  end

  // drain sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= T_RUN;
      head <= '0;
      aborting <= 1'b0;
      failed_valid <= 1'b0;
      failed <= '0;
      done_valid <= 1'b0;
      done <= '0;
    end else begin
      done_valid <= 1'b0;
      if (release_valid) begin
        head <= head + 1'b1;
      end

      if (abort_take && (state == T_RUN || state == T_DRAIN)) begin
        aborting <= 1'b1;
      end

      case (state)
        T_RUN: begin
          if (abort_take || fail_valid) begin
            state <= T_DRAIN;
          end
        end

        T_DRAIN: begin
          if ((aborting || (fail_valid && fail_layer == head)) && settle == SETTLE_W'(SETTLE_CYCLES)
              && !admit_busy && !abort_take) begin
            failed_valid <= fail_valid;
            failed <= fail_layer;
            state <= T_RECORD;
          end
        end

        T_RECORD: begin
          if (!alloc[head_plan]) begin
            state <= T_TAKE;
          end
        end

        T_TAKE: begin
          if (!desc_valid) begin
            state <= T_FLUSH;
          end
        end

        T_FLUSH: begin
          head <= next_layer;
          aborting <= 1'b0;
          failed_valid <= 1'b0;
          state <= T_RUN;
        end

        default: state <= T_RUN;
      endcase

      // records, one a cycle in push order
      if (release_valid) begin
        done_valid <= 1'b1;
        done.layer <= head;
        done.cause <= send_ok ? CAUSE_OK : drain_cause;
        done.err_addr <= (send_drain && failed_valid && head == failed) ? err_addr[head_plan] : '0;
        done.saturated <= (send_ok || drain_cause != CAUSE_CANCELLED) ? saturated[head_plan] : '0;
        done.cycles <= cycle - start_cycle[head_plan] + 1'b1;
      end else if (take && pop) begin
        done_valid <= 1'b1;
        done.layer <= pop_layer;
        done.cause <= CAUSE_CANCELLED;
        done.err_addr <= '0;
        done.saturated <= '0;
        done.cycles <= STAT_W'(1);
      end
    end
  end

endmodule
