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
    input logic row_done,

    // write requests
    output logic wr_valid,
    input logic wr_ready,
    output wr_req_t wr_req,
    output logic wr_across,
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

  localparam int MARKS = 32;
  localparam int READY_W = OBUF_LAW + 2;
  localparam int MARK_COUNT_W = $clog2(MARKS + 1);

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

  // per request, popped by src_done and by done in request order
  typedef struct packed {logic [OBUF_LAW:0] free_words;} src_mark_t;

  typedef struct packed {logic slot_last;} done_mark_t;

  slot_t slots[OUT_SLOTS];
  logic [OUT_SLOT_W:0] push_ptr;
  logic [OUT_SLOT_W:0] issue_ptr;
  logic [OUT_SLOT_W:0] retire_ptr;

  // each pointer reads its own fields of the slot and the plan
  /* verilator lint_off UNUSEDSIGNAL */
  slot_t head;
  plan_t p;
  slot_t rs;
  plan_t piece_plan;
  /* verilator lint_on UNUSEDSIGNAL */

  // rows written and not yet in a piece
  logic [READY_W-1:0] rows_ready;

  // head slot progress
  logic [SLOT_ROWS_W-1:0] rows_taken;
  logic [SLOT_ROWS_W-1:0] rows_left;
  logic [SLOT_ROWS_W-1:0] rows_avail;
  logic [OBUF_LAW:0] slot_freed;
  logic [ADDR_W-1:0] cursor_addr;
  logic [OBUF_LAW-1:0] cursor_src;
  logic [SLOT_ROWS_W-1:0] steps_left;
  logic row_mode;
  logic whole;
  logic form;
  logic [SLOT_ROWS_W-1:0] take_rows;
  logic take_last;
  logic [ADDR_W-1:0] take_addr;
  logic [OBUF_LAW-1:0] take_src;

  // piece being issued
  logic issuing;
  logic [PLAN_W-1:0] piece_plan_index;
  logic piece_across;
  logic [SLOT_ROWS_W-1:0] piece_rows;
  logic [OUT_CH_W-1:0] piece_chans;
  logic [OUT_CH_W-1:0] chan;
  logic [ADDR_W-1:0] chan_addr;
  logic [OBUF_LAW-1:0] piece_src;
  logic [OBUF_LAW:0] piece_free;
  logic piece_slot_last;
  logic req_last;
  logic load;

  // request register side fields
  logic [OBUF_LAW:0] wr_free;
  logic wr_slot_last;
  logic accept;

  // marks, whose room is checked before a request loads
  /* verilator lint_off UNUSEDSIGNAL */
  logic src_mark_ready;
  logic done_mark_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic src_mark_valid;
  src_mark_t src_mark_in;
  src_mark_t src_mark;
  logic [MARK_COUNT_W-1:0] src_mark_count;
  logic done_mark_valid;
  done_mark_t done_mark_in;
  done_mark_t done_mark;
  logic [MARK_COUNT_W-1:0] done_mark_count;
  logic mark_room;

  logic [MAX_GROUPS-1:0][MAP_W-1:0] wm;

  // a push still in its register counts, because two one-row slots can start back to back
  assign slot_room = ((push_ptr - retire_ptr) + (OUT_SLOT_W + 1)'(slot_push)
      < (OUT_SLOT_W + 1)'(OUT_SLOTS));
  assign head = slots[issue_ptr[OUT_SLOT_W-1:0]];
  assign rs = slots[retire_ptr[OUT_SLOT_W-1:0]];
  assign p = plans[head.plan];
  assign piece_plan = plans[piece_plan_index];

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

  // piece of the head slot
  assign row_mode = (p.out_ch_pitch == ADDR_W'(p.out_width)) && (head.chans > OUT_CH_W'(1));
  assign rows_left = head.rows - rows_taken;
  assign rows_avail = (rows_ready < READY_W'(rows_left)) ? SLOT_ROWS_W'(rows_ready) : rows_left;
  assign whole = (rows_avail == rows_left);
  assign take_rows = row_mode ? SLOT_ROWS_W'(1) : rows_avail;
  assign take_last = (take_rows == rows_left);
  assign take_addr = (rows_taken == '0) ? head.group_addr + head.row_addr : cursor_addr;
  assign take_src = (rows_taken == '0) ? head.base : cursor_src;

  assign req_last = (chan + 1'b1 == piece_chans) || piece_across;
  assign mark_room = (32'(src_mark_count) + 32'(wr_valid) < MARKS)
      && (32'(done_mark_count) + 32'(wr_valid) < MARKS);
  assign load = issuing && (!wr_valid || wr_ready) && mark_room;
  assign form = (issue_ptr != push_ptr) && (!issuing || load && req_last) && steps_left == '0
      && write_go[head.plan] && !squash[p.layer] && rows_avail != '0
      && (row_mode || whole);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      push_ptr <= '0;
      issue_ptr <= '0;
      rows_ready <= '0;
      rows_taken <= '0;
      slot_freed <= '0;
      steps_left <= '0;
      issuing <= 1'b0;
    end else begin
      if (slot_push) begin
        push_ptr <= push_ptr + 1'b1;
      end
      rows_ready <= rows_ready + READY_W'(row_done) - (form ? READY_W'(take_rows) : '0);

      if (load && req_last) begin
        issuing <= 1'b0;
      end
      if (form) begin
        issuing <= 1'b1;
        if (take_last) begin
          issue_ptr  <= issue_ptr + 1'b1;
          rows_taken <= '0;
          slot_freed <= '0;
        end else begin
          rows_taken <= rows_taken + take_rows;
          slot_freed <= slot_freed + (row_mode ? (OBUF_LAW + 1)'(p.out_words) : '0);
          steps_left <= take_rows - 1'b1;
        end
      end else if (steps_left != '0) begin
        steps_left <= steps_left - 1'b1;
      end
    end
  end

  // the cursor walks to the first row of the next piece, one row a cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cursor_addr <= '0;
      cursor_src  <= '0;
    end else if (form) begin
      cursor_addr <= take_addr + p.out_row_pitch;
      cursor_src  <= take_src + OBUF_LAW'(p.out_words);
    end else if (steps_left != '0) begin
      cursor_addr <= cursor_addr + p.out_row_pitch;
      cursor_src  <= cursor_src + OBUF_LAW'(p.out_words);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      piece_plan_index <= '0;
      piece_across <= 1'b0;
      piece_rows <= '0;
      piece_chans <= '0;
      piece_src <= '0;
      piece_free <= '0;
      piece_slot_last <= 1'b0;
      chan <= '0;
      chan_addr <= '0;
    end else if (form) begin
      piece_plan_index <= head.plan;
      piece_across <= row_mode;
      piece_rows <= take_rows;
      piece_chans <= head.chans;
      piece_src <= take_src;
      piece_free <= take_last ? head.words - slot_freed :
          (row_mode ? (OBUF_LAW + 1)'(p.out_words) : '0);
      piece_slot_last <= take_last;
      chan <= '0;
      chan_addr <= take_addr;
    end else if (load) begin
      chan <= chan + 1'b1;
      chan_addr <= chan_addr + piece_plan.out_ch_pitch;
    end
  end

  // request register
  assign accept = wr_valid && wr_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_valid <= 1'b0;
    end else if (load) begin
      wr_valid <= 1'b1;
    end else if (wr_ready) begin
      wr_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      wr_req.layer <= piece_plan.layer;
      wr_req.base <= chan_addr;
      wr_req.row_bytes <= ROW_BYTES_W'(piece_plan.out_width);
      wr_req.rows <= piece_across ? ROWS_W'(piece_chans) : ROWS_W'(piece_rows);
      wr_req.pitch <= piece_across ? piece_plan.out_ch_pitch : piece_plan.out_row_pitch;
      wr_req.src <= {chan[OBUF_AW-OBUF_LAW-1:0], piece_src};
      wr_across <= piece_across;
      wr_free <= req_last ? piece_free : '0;
      wr_slot_last <= req_last && piece_slot_last;
    end
  end

  // marks, in request order
  assign src_mark_in.free_words = wr_free;
  assign done_mark_in.slot_last = wr_slot_last;

  gw_fifo #(
      .WIDTH($bits(src_mark_t)),
      .DEPTH(MARKS)
  ) u_src_marks (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(accept),
      .in_ready(src_mark_ready),
      .in_data(src_mark_in),
      .out_valid(src_mark_valid),
      .out_ready(src_done),
      .out_data(src_mark),
      .count(src_mark_count)
  );

  gw_fifo #(
      .WIDTH($bits(done_mark_t)),
      .DEPTH(MARKS)
  ) u_done_marks (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(accept),
      .in_ready(done_mark_ready),
      .in_data(done_mark_in),
      .out_valid(done_mark_valid),
      .out_ready(wr_done),
      .out_data(done_mark),
      .count(done_mark_count)
  );

  // buffer words come back as their request has been read
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      obuf_free_valid <= 1'b0;
      obuf_free_words <= '0;
    end else begin
      obuf_free_valid <= src_done && src_mark_valid && (src_mark.free_words != '0);
      obuf_free_words <= src_mark.free_words;
    end
  end

  // a slot retires when the responses of all its requests are back
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      retire_ptr <= '0;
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
      if (wr_done && done_mark_valid && done_mark.slot_last) begin
        retire_ptr <= retire_ptr + 1'b1;
        layer_complete <= rs.layer_last;
        layer_complete_plan <= rs.plan;
        if (!wm_valid || wm_layer != plans[rs.plan].layer) begin
          wm <= '0;
        end
        wm_valid <= 1'b1;
        wm_layer <= plans[rs.plan].layer;
        wm[rs.group[WM_GROUP_W-1:0]] <= rs.row_end;
      end
    end
  end

  assign wm_rows = wm[chain_group];

endmodule
