module gw_seq_fetch
  import gw_pkg::*;
  import gw_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // plans
    input plan_t [PLANS-1:0] plans,
    input logic [PLANS-1:0] read_go,
    input logic [LAYER_W-1:0] next_layer,
    input logic [QUEUE_DEPTH-1:0] squash,

    // line requests from the act walker
    input logic act_valid,
    input rd_req_t act_req,
    output logic act_ack,

    // read request port
    output logic rd_valid,
    input logic rd_ready,
    output rd_req_t rd_req,

    // end of a layer's requests
    output logic wgt_end,
    output logic [PLAN_W-1:0] wgt_end_plan,
    output logic [COUNT_W-1:0] wgt_issued,
    output logic param_end,
    output logic [PLAN_W-1:0] param_end_plan,
    output logic [COUNT_W-1:0] param_issued,

    // weight blocks
    input logic block_loaded,
    input logic block_bad,
    output logic [COUNT_W-1:0] blocks_good,

    // parameter groups
    input logic pslot_loaded,
    input logic [LANES-1:0] pslot_bad,
    input logic pslot_released,
    output logic [COUNT_W-1:0] params_good,
    output logic param_error
);

  typedef enum logic [2:0] {
    W_IDLE,
    W_BAND,
    W_REQ,
    W_NEXT,
    W_END
  } state_e;

  // weight walker
  state_e w_state;
  logic [LAYER_W-1:0] w_cur;
  // each walker reads its own fields of the plan
  /* verilator lint_off UNUSEDSIGNAL */
  plan_t wp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic w_dw;
  logic [MAP_W-1:0] w_band_first;
  logic [GROUP_W-1:0] w_group;
  logic [CH_W-1:0] w_chan;
  logic [ADDR_W-1:0] w_addr;
  logic [WGT_AW-1:0] w_dest;
  logic [COUNT_W-1:0] w_loaded;
  logic w_valid;
  rd_req_t w_req;
  logic w_ack;
  logic w_load;
  logic w_room;
  logic [COUNT_W-1:0] w_ahead;
  logic w_bad_seen;

  // param walker
  state_e p_state;
  logic [LAYER_W-1:0] p_cur;
  /* verilator lint_off UNUSEDSIGNAL */
  plan_t pp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MAP_W-1:0] p_band_first;
  logic [GROUP_W-1:0] p_group;
  logic [ADDR_W-1:0] p_addr;
  logic [COUNT_W-1:0] p_visit;
  logic [COUNT_W-1:0] p_released;
  logic p_valid;
  rd_req_t p_req;
  logic p_ack;
  logic p_load;
  logic [COUNT_W-1:0] p_ahead;
  logic [PSLOTS-1:0][OUT_CH_W-1:0] p_chans;
  logic [PSLOT_W-1:0] p_load_slot;
  logic p_bad_seen;
  logic p_bad_now;

  assign wp = plans[w_cur[PLAN_W-1:0]];
  assign w_dw = (wp.kernel == KERNEL_DW3X3);
  assign w_ahead = wgt_issued - w_loaded;
  assign w_room = (w_ahead < COUNT_W'(BLOCKS_AHEAD));
  assign w_load = (w_state == W_REQ) && (!w_valid || w_ack) && w_room && !squash[w_cur];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      w_state <= W_IDLE;
      w_cur <= flush ? next_layer : '0;
      w_valid <= 1'b0;
      w_dest <= '0;
      wgt_issued <= '0;
      wgt_end <= 1'b0;

      // walk registers are cleared by reset only, a flush leaves them to be loaded again
      if (!rst_n) begin
        w_band_first <= '0;
        w_group <= '0;
        w_chan <= '0;
        w_addr <= '0;
      end
    end else begin
      wgt_end <= 1'b0;
      if (w_ack) begin
        w_valid <= 1'b0;
      end
      case (w_state)
        W_IDLE: begin
          if (read_go[w_cur[PLAN_W-1:0]] && wp.layer == w_cur && !squash[w_cur]) begin
            w_band_first <= '0;
            w_state <= W_BAND;
          end
        end

        W_BAND: begin
          w_group <= '0;
          w_chan  <= '0;
          w_addr  <= wp.wgt_base;
          w_state <= W_REQ;
        end

        W_REQ: begin
          if (w_load) begin
            w_valid <= 1'b1;
            w_req.client <= CLIENT_WGT;
            w_req.layer <= wp.layer;
            w_req.base <= w_addr;
            w_req.row_bytes <= ROW_BYTES_W'(w_dw ? WGT_DW_BLOCK_BYTES : WGT_BLOCK_BYTES);
            w_req.rows <= ROWS_W'(1);
            w_req.pitch <= ADDR_W'(w_dw ? WGT_DW_BLOCK_BYTES : WGT_BLOCK_BYTES);
            w_req.dest <= STORE_AW'(w_dest);
            w_req.store_step <= STORE_AW'(w_dw ? WGT_DW_BLOCK_WORDS : WGT_BLOCK_WORDS);
            wgt_issued <= wgt_issued + 1'b1;
            w_addr <= w_addr + ADDR_W'(w_dw ? WGT_DW_BLOCK_BYTES : WGT_BLOCK_BYTES);
            w_dest <= w_dest + WGT_AW'(w_dw ? WGT_DW_BLOCK_WORDS : WGT_BLOCK_WORDS);
            w_chan <= w_chan + CH_W'(chunk_chans(wp.kernel));
            w_state <= W_NEXT;
          end
        end

        W_NEXT: begin
          if (!w_dw && w_chan < wp.in_channels) begin
            w_state <= W_REQ;
          end else if (w_group + 1'b1 < wp.groups) begin
            w_group <= w_group + 1'b1;
            w_chan  <= '0;
            w_state <= W_REQ;
          end else if ((MAP_W + 1)'(w_band_first) + (MAP_W + 1)'(wp.band_rows) <
                       (MAP_W + 1)'(wp.calc_height)) begin
            w_band_first <= w_band_first + wp.band_rows;
            w_state <= W_BAND;
          end else begin
            w_state <= W_END;
          end
        end

        W_END: begin
          wgt_end <= 1'b1;
          wgt_end_plan <= w_cur[PLAN_W-1:0];
          w_cur <= w_cur + 1'b1;
          w_state <= W_IDLE;
        end

        default: w_state <= W_IDLE;
      endcase
    end
  end

  // blocks copied into the stationary sets; nothing after a bad block counts
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      w_loaded <= '0;
      blocks_good <= '0;
      w_bad_seen <= 1'b0;
    end else if (block_loaded) begin
      w_loaded <= w_loaded + 1'b1;
      if (block_bad) begin
        w_bad_seen <= 1'b1;
      end else if (!w_bad_seen) begin
        blocks_good <= blocks_good + 1'b1;
      end
    end
  end

  // parameter walker, one group per band and group
  assign pp = plans[p_cur[PLAN_W-1:0]];
  assign p_ahead = p_visit - p_released;
  assign p_load = (p_state == W_REQ) && (!p_valid || p_ack) &&
      (p_ahead < COUNT_W'(PSLOTS)) && !squash[p_cur];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      p_state <= W_IDLE;
      p_cur <= flush ? next_layer : '0;
      p_valid <= 1'b0;
      p_visit <= '0;
      param_issued <= '0;
      param_end <= 1'b0;

      if (!rst_n) begin
        p_band_first <= '0;
        p_group <= '0;
        p_addr <= '0;
      end
    end else begin
      param_end <= 1'b0;
      if (p_ack) begin
        p_valid <= 1'b0;
      end
      case (p_state)
        W_IDLE: begin
          if (read_go[p_cur[PLAN_W-1:0]] && pp.layer == p_cur && !squash[p_cur]) begin
            p_band_first <= '0;
            p_state <= W_BAND;
          end
        end

        W_BAND: begin
          p_group <= '0;
          p_addr  <= pp.param_base;
          p_state <= W_REQ;
        end

        W_REQ: begin
          if (p_load) begin
            p_valid <= 1'b1;
            p_req.client <= CLIENT_PARAM;
            p_req.layer <= pp.layer;
            p_req.base <= p_addr;
            p_req.row_bytes <= ROW_BYTES_W'(PARAM_GROUP_BYTES);
            p_req.rows <= ROWS_W'(1);
            p_req.pitch <= ADDR_W'(PARAM_GROUP_BYTES);
            p_req.dest <= STORE_AW'(p_visit[PSLOT_W-1:0]) << $clog2(PARAM_GROUP_WORDS);
            p_req.store_step <= STORE_AW'(PARAM_GROUP_WORDS);
            p_chans[p_visit[PSLOT_W-1:0]] <= (pp.kernel == KERNEL_DW3X3 &&
                pp.in_channels - (CH_W'(p_group) << GROUP_SHIFT) < CH_W'(LANES)) ?
                OUT_CH_W'(pp.in_channels - (CH_W'(p_group) << GROUP_SHIFT)) : OUT_CH_W'(LANES);
            p_visit <= p_visit + 1'b1;
            param_issued <= param_issued + 1'b1;
            p_addr <= p_addr + ADDR_W'(PARAM_GROUP_BYTES);
            p_state <= W_NEXT;
          end
        end

        W_NEXT: begin
          if (p_group + 1'b1 < pp.groups) begin
            p_group <= p_group + 1'b1;
            p_state <= W_REQ;
          end else if ((MAP_W + 1)'(p_band_first) + (MAP_W + 1)'(pp.band_rows) <
                       (MAP_W + 1)'(pp.calc_height)) begin
            p_band_first <= p_band_first + pp.band_rows;
            p_state <= W_BAND;
          end else begin
            p_state <= W_END;
          end
        end

        W_END: begin
          param_end <= 1'b1;
          param_end_plan <= p_cur[PLAN_W-1:0];
          p_cur <= p_cur + 1'b1;
          p_state <= W_IDLE;
        end

        default: p_state <= W_IDLE;
      endcase
    end
  end

  // parameter groups received; only the records of real channels count
  always_comb begin
    logic [LANES-1:0] mask;
    for (int l = 0; l < LANES; l++) begin
      mask[l] = (OUT_CH_W'(l) < p_chans[p_load_slot]);
    end
    p_bad_now = |(pslot_bad & mask);
  end

  assign param_error = pslot_loaded && p_bad_now;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      p_load_slot <= '0;
      p_released  <= '0;
      params_good <= '0;
      p_bad_seen  <= 1'b0;
    end else begin
      if (pslot_loaded) begin
        p_load_slot <= p_load_slot + 1'b1;
        if (p_bad_now) begin
          p_bad_seen <= 1'b1;
        end else if (!p_bad_seen) begin
          params_good <= params_good + 1'b1;
        end
      end
      if (pslot_released) begin
        p_released <= p_released + 1'b1;
      end
    end
  end

  // one request a cycle, parameters and weights ahead of lines
  logic load_out;

  assign load_out = !rd_valid || rd_ready;
  assign p_ack = load_out && p_valid;
  assign w_ack = load_out && w_valid && !p_valid;
  assign act_ack = load_out && act_valid && !p_valid && !w_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rd_valid <= 1'b0;
    end else if (load_out) begin
      rd_valid <= p_valid || w_valid || act_valid;
      if (p_valid) begin
        rd_req <= p_req;
      end else if (w_valid) begin
        rd_req <= w_req;
      end else begin
        rd_req <= act_req;
      end
    end
  end

endmodule
