module gw_seq_write
  import gw_pkg::*;
  import gw_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // plans
    input plan_t [PLANS-1:0] plans,
    input logic [PLANS-1:0] write_go,
    input logic [QUEUE_DEPTH-1:0] squash,

    // slots from the compute walker
    input logic slot_push,
    input logic [PLAN_W-1:0] slot_plan,
    input logic [GROUP_W-1:0] slot_group,
    input logic [MAP_W-1:0] slot_row_end,
    input logic [SLOT_ROWS_W-1:0] slot_rows,
    input logic [OBUF_LAW-1:0] slot_base,
    input logic [OUT_CH_W-1:0] slot_chans,
    input logic [OBUF_LAW:0] slot_words,
    input logic [ADDR_W-1:0] slot_group_addr,
    input logic [ADDR_W-1:0] slot_row_addr,
    input logic slot_layer_last,
    output logic slot_room,
    input logic slot_done,

    // write requests
    output logic wr_valid,
    input logic wr_ready,
    output wr_req_t wr_req,
    input logic src_done,
    input logic wr_done,
    input logic wr_done_err,

    // output buffer words released
    output logic obuf_free_valid,
    output logic [OBUF_LAW:0] obuf_free_words,

    // layer writes acknowledged
    output logic layer_complete,
    output logic [PLAN_W-1:0] layer_complete_plan,
    output logic write_error,
    output logic [LAYER_W-1:0] write_error_layer,

    // row watermark of the layer being retired
    input logic [WM_GROUP_W-1:0] chain_group,
    output logic [LAYER_W-1:0] wm_layer,
    output logic wm_valid,
    output logic [MAP_W-1:0] wm_rows
);

  typedef struct packed {
    logic [PLAN_W-1:0] plan;
    logic [GROUP_W-1:0] group;
    logic [MAP_W-1:0] row_end;
    logic [SLOT_ROWS_W-1:0] rows;
    logic [OBUF_LAW-1:0] base;
    logic [OUT_CH_W-1:0] chans;
    logic [OBUF_LAW:0] words;
    logic [ADDR_W-1:0] group_addr;
    logic [ADDR_W-1:0] row_addr;
    logic layer_last;
  } slot_t;

  typedef enum logic [1:0] {
    W_IDLE,
    W_START,
    W_REQ
  } state_e;

  slot_t slots[OUT_SLOTS];
  logic [OUT_SLOT_W:0] push_ptr;
  logic [OUT_SLOT_W:0] issue_ptr;
  logic [OUT_SLOT_W:0] free_ptr;
  logic [OUT_SLOT_W:0] retire_ptr;
  logic [OUT_SLOT_W:0] slots_done;

  state_e state;
  // each pointer reads its own fields of the slot and the plan
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t head;
  plan_t p;
  logic [OUT_CH_W-1:0] chan;
  logic [ADDR_W-1:0] addr;
  logic load;
  logic start;

  slot_t fs;
  slot_t rs;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [OUT_CH_W-1:0] src_count;
  logic [OUT_CH_W-1:0] done_count;
  logic [MAX_GROUPS-1:0][MAP_W-1:0] wm;

  // a push still in its register counts, because two one-row slots can start back to back
  assign slot_room = ((push_ptr - retire_ptr) + (OUT_SLOT_W + 1)'(slot_push)
      < (OUT_SLOT_W + 1)'(OUT_SLOTS));
  assign head = slots[issue_ptr[OUT_SLOT_W-1:0]];
  assign fs = slots[free_ptr[OUT_SLOT_W-1:0]];
  assign rs = slots[retire_ptr[OUT_SLOT_W-1:0]];
  assign p = plans[head.plan];

  // slot ring
  always_ff @(posedge clk) begin
    if (slot_push) begin
      slots[push_ptr[OUT_SLOT_W-1:0]] <= '{
          plan: slot_plan,
          group: slot_group,
          row_end: slot_row_end,
          rows: slot_rows,
          base: slot_base,
          chans: slot_chans,
          words: slot_words,
          group_addr: slot_group_addr,
          row_addr: slot_row_addr,
          layer_last: slot_layer_last
      };
    end
  end

  // one request per channel of a finished slot
  assign start = (state == W_IDLE) && issue_ptr != push_ptr && (slots_done != '0 || slot_done)
      && write_go[head.plan] && !squash[p.layer];
  assign load = (state == W_REQ) && (!wr_valid || wr_ready);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= W_IDLE;
      push_ptr <= '0;
      issue_ptr <= '0;
      slots_done <= '0;
      wr_valid <= 1'b0;
    end else begin
      if (slot_push) begin
        push_ptr <= push_ptr + 1'b1;
      end
      if (wr_ready) begin
        wr_valid <= 1'b0;
      end

      case (state)
        W_IDLE: begin
          if (start) begin
            state <= W_START;
          end
        end

        W_START: begin
          addr  <= head.group_addr + head.row_addr;
          chan  <= '0;
          state <= W_REQ;
        end

        W_REQ: begin
          if (load) begin
            wr_valid <= 1'b1;
            wr_req.layer <= p.layer;
            wr_req.base <= addr;
            wr_req.row_bytes <= ROW_BYTES_W'(p.out_width);
            wr_req.rows <= ROWS_W'(head.rows);
            wr_req.pitch <= p.out_row_pitch;
            wr_req.src <= {chan[OBUF_AW-OBUF_LAW-1:0], head.base};
            addr <= addr + p.out_ch_pitch;
            chan <= chan + 1'b1;
            if (chan + 1'b1 == head.chans) begin
              issue_ptr <= issue_ptr + 1'b1;
              state <= W_IDLE;
            end
          end
        end

        default: state <= W_IDLE;
      endcase

      slots_done <= slots_done + (OUT_SLOT_W + 1)'(slot_done) - (OUT_SLOT_W + 1)'(start);
    end
  end

  // buffer words come back once every channel of the slot has been read
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      free_ptr <= '0;
      src_count <= '0;
      obuf_free_valid <= 1'b0;
      obuf_free_words <= '0;
    end else begin
      obuf_free_valid <= 1'b0;
      if (src_done) begin
        if (src_count + 1'b1 == fs.chans) begin
          src_count <= '0;
          free_ptr <= free_ptr + 1'b1;
          obuf_free_valid <= 1'b1;
          obuf_free_words <= fs.words;
        end else begin
          src_count <= src_count + 1'b1;
        end
      end
    end
  end

  // a slot retires when every write response head back
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      retire_ptr <= '0;
      done_count <= '0;
      layer_complete <= 1'b0;
      layer_complete_plan <= '0;
      write_error <= 1'b0;
      write_error_layer <= '0;
      wm_valid <= 1'b0;
      wm_layer <= '0;
      wm <= '0;
    end else begin
      layer_complete <= 1'b0;
      write_error <= wr_done && wr_done_err;
      write_error_layer <= plans[rs.plan].layer;
      if (wr_done) begin
        if (done_count + 1'b1 == rs.chans) begin
          done_count <= '0;
          retire_ptr <= retire_ptr + 1'b1;
          layer_complete <= rs.layer_last;
          layer_complete_plan <= rs.plan;
          if (!wm_valid || wm_layer != plans[rs.plan].layer) begin
            wm <= '0;
          end
          wm_valid <= 1'b1;
          wm_layer <= plans[rs.plan].layer;
          wm[rs.group[WM_GROUP_W-1:0]] <= rs.row_end;
        end else begin
          done_count <= done_count + 1'b1;
        end
      end
    end
  end

  assign wm_rows = wm[chain_group];

endmodule
