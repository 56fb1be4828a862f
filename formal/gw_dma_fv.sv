module gw_dma_fv
  import gw_pkg::*;
#(
    parameter int PICK_W = 512
) (
    input logic clk,
    input logic rst_n,
    input logic [PICK_W-1:0] pick_in
);

  localparam int CLIENTS = 3;
  localparam int LANE_W = $clog2(AXI_STRB_W);
  localparam int PAGE_BEAT_W = $clog2(PAGE_BYTES / AXI_STRB_W);
  localparam int WORD_LANE_W = $clog2(WORD_BYTES);
  localparam int BANK_W = OBUF_AW - OBUF_LAW;
`ifdef FORMAL
  // short requests near a page end, so that bursts meet the 4 KiB boundary early, and few
  // enough free bits that the bounded proofs reach a whole request
  localparam int ROWS_MAX = 2;
  localparam int ROW_BYTES_PICK_W = 5;
  localparam int BASE_PICK_W = 5;
  localparam int PITCH_PICK_W = 5;
  localparam int DEST_PICK_W = 2;
  localparam int LAYER_PICK_W = 1;
`else
  localparam int ROWS_MAX = 4;
  localparam int ROW_BYTES_PICK_W = 7;
  localparam int BASE_PICK_W = 8;
  localparam int PITCH_PICK_W = 12;
  localparam int DEST_PICK_W = STORE_AW;
  localparam int LAYER_PICK_W = LAYER_W;
`endif
  localparam int ROW_PICK_W = $clog2(ROWS_MAX);
  localparam logic [ADDR_W-1:0] NEAR_PAGE = ADDR_W'(PAGE_BYTES - (1 << BASE_PICK_W));
  localparam int CNT_W = 10;
  localparam int ADDR_KEEP_W = 20;
  localparam int SEQ_W = 3;
  localparam int RQ_DEPTH = 16;
  localparam int RQ_PTR_W = $clog2(RQ_DEPTH);
  localparam int AQ_DEPTH = 16;
  localparam int AQ_PTR_W = $clog2(AQ_DEPTH);
  localparam int RD_SLOTS = 2;
  localparam int WR_SLOTS = 2;

  // free choices of the environment
  typedef struct packed {
    logic ar_ready;
    logic r_valid;
    logic [1:0] r_resp;
    logic [31:0] r_data;
    logic aw_ready;
    logic w_ready;
    logic b_valid;
    logic [1:0] b_resp;
    logic obuf_ready;
    logic obuf_rsp;
    logic [31:0] obuf_data;
    logic [CLIENTS-1:0] fill_ready;
    logic rd_valid;
    logic [1:0] rd_client;
    logic [LAYER_PICK_W-1:0] rd_layer;
    logic rd_near;
    logic [BASE_PICK_W-1:0] rd_base;
    logic [ROW_BYTES_PICK_W-1:0] rd_row_bytes;
    logic [ROW_PICK_W-1:0] rd_rows;
    logic rd_merged;
    logic [PITCH_PICK_W-1:0] rd_pitch;
    logic [DEST_PICK_W-1:0] rd_dest;
    logic rd_gap;
    logic wr_valid;
    logic [LAYER_PICK_W-1:0] wr_layer;
    logic wr_near;
    logic [BASE_PICK_W-1:0] wr_base;
    logic [ROW_BYTES_PICK_W-1:0] wr_row_bytes;
    logic [ROW_PICK_W-1:0] wr_rows;
    logic wr_merged;
    logic [PITCH_PICK_W-1:0] wr_pitch;
    logic [OBUF_AW-1:0] wr_src;
    logic wr_across;
    logic squash_go;
    logic [QUEUE_DEPTH-1:0] squash_set;
    logic flush;
  } pick_t;

  pick_t pick;

  // squash rarely in simulation, so that most traffic completes
  always_comb begin
    pick = pick_t'(pick_in[$bits(pick_t)-1:0]);
`ifndef FORMAL
    pick.squash_go = pick.squash_go && (pick_in[PICK_W-1-:8] == '0);
`endif
  end

  gw_axi_if axi ();
  gw_rd_req_if rd_req ();
  gw_wr_req_if wr_req ();
  gw_dma_ctl_if ctl ();
  gw_fill_if fill_act ();
  gw_fill_if fill_wgt ();
  gw_fill_if fill_param ();
  gw_obuf_rd_if obuf ();

  gw_dma dut (
      .clk(clk),
      .rst_n(rst_n),
      .axi(axi),
      .rd_req(rd_req),
      .wr_req(wr_req),
      .ctl(ctl),
      .fill_act(fill_act),
      .fill_wgt(fill_wgt),
      .fill_param(fill_param),
      .obuf(obuf)
  );

  // request geometry, summed row by row to keep multipliers out of the model
  function automatic logic [CNT_W-1:0] beats_of(logic [ADDR_W-1:0] base,
                                                logic [ROW_BYTES_W-1:0] row_bytes,
                                                logic [ROWS_W-1:0] rows, logic [ADDR_W-1:0] pitch);
    logic [ADDR_W-1:0] start;
    logic [ROW_BYTES_W+ROW_PICK_W:0] span;
    logic [CNT_W-1:0] total;
    start = base;
    span = '0;
    total = '0;
    for (int i = 0; i < ROWS_MAX; i++) begin
      if (i < 32'(rows)) begin
        span += (ROW_BYTES_W + ROW_PICK_W + 1)'(row_bytes);
        total += CNT_W'(((32'(start[LANE_W-1:0]) + 32'(row_bytes) - 1) >> LANE_W) + 1);
        start += pitch;
      end
    end
    if (pitch == ADDR_W'(row_bytes)) begin
      total = CNT_W'(((32'(base[LANE_W-1:0]) + 32'(span) - 1) >> LANE_W) + 1);
    end
    return total;
  endfunction

  function automatic logic [CNT_W-1:0] bytes_of(logic [ROW_BYTES_W-1:0] row_bytes,
                                                logic [ROWS_W-1:0] rows);
    logic [CNT_W-1:0] total;
    total = '0;
    for (int i = 0; i < ROWS_MAX; i++) begin
      if (i < 32'(rows)) begin
        total += CNT_W'(row_bytes);
      end
    end
    return total;
  endfunction

  function automatic logic [CNT_W-1:0] words_of(logic [ROW_BYTES_W-1:0] row_bytes);
    return CNT_W'((32'(row_bytes) + WORD_BYTES - 1) >> WORD_LANE_W);
  endfunction

  function automatic logic [CNT_W-1:0] ones(logic [AXI_STRB_W-1:0] strb);
    logic [CNT_W-1:0] total;
    total = '0;
    for (int b = 0; b < AXI_STRB_W; b++) begin
      total += CNT_W'(strb[b]);
    end
    return total;
  endfunction

  // squash sets per layer and clears only when both engines are idle, as a flush does
  logic [QUEUE_DEPTH-1:0] squash;

`ifdef GW_FV_SQUASH
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      squash <= '0;
    end else if (pick.flush && ctl.rd_idle && ctl.wr_idle) begin
      squash <= '0;
    end else if (pick.squash_go) begin
      squash <= squash | pick.squash_set;
    end
  end
`else
  assign squash = '0;
`endif

  assign ctl.squash = squash;

  // handshakes
  logic ar_take;
  logic r_take;
  logic r_end;
  logic aw_take;
  logic w_take;
  logic w_end;
  logic b_take;
  logic rd_accept;
  logic wr_accept;
  logic obuf_take;

  assign ar_take = axi.arvalid && axi.arready;
  assign r_take = axi.rvalid && axi.rready;
  assign r_end = r_take && axi.rlast;
  assign aw_take = axi.awvalid && axi.awready;
  assign w_take = axi.wvalid && axi.wready;
  assign w_end = w_take && axi.wlast;
  assign b_take = axi.bvalid && axi.bready;
  assign rd_accept = rd_req.valid && rd_req.ready;
  assign wr_accept = wr_req.valid && wr_req.ready;
  assign obuf_take = obuf.req_valid && obuf.req_ready;

  // read subordinate, answering accepted bursts in order
  logic [RQ_DEPTH-1:0][ADDR_KEEP_W-1:0] rq_addr;
  logic [RQ_DEPTH-1:0][AXI_LEN_W-1:0] rq_len;
  logic [RQ_PTR_W-1:0] rq_head;
  logic [RQ_PTR_W-1:0] rq_tail;
  logic [RQ_PTR_W:0] reads;
  logic [AXI_LEN_W-1:0] r_beat;
  logic r_hold;
  logic [1:0] r_resp_hold;

  assign axi.arready = pick.ar_ready;
  assign axi.rvalid = (reads != '0) && (r_hold || pick.r_valid);
  assign axi.rlast = (r_beat == rq_len[rq_head]);
  assign axi.rresp = r_hold ? r_resp_hold : pick.r_resp;
  assign axi.rdata = {4{pick.r_data}};
  assign axi.rid = '0;

  always_ff @(posedge clk) begin
    if (ar_take) begin
      rq_addr[rq_tail] <= axi.araddr[ADDR_KEEP_W-1:0];
      rq_len[rq_tail]  <= axi.arlen;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rq_head <= '0;
      rq_tail <= '0;
      reads <= '0;
      r_beat <= '0;
      r_hold <= 1'b0;
      r_resp_hold <= '0;
    end else begin
      if (ar_take) begin
        rq_tail <= rq_tail + 1'b1;
      end
      if (r_end) begin
        rq_head <= rq_head + 1'b1;
      end
      reads <= reads + (RQ_PTR_W + 1)'(ar_take) - (RQ_PTR_W + 1)'(r_end);
      if (r_take) begin
        r_beat <= axi.rlast ? '0 : r_beat + 1'b1;
      end
      r_hold <= axi.rvalid && !axi.rready;
      r_resp_hold <= axi.rresp;
    end
  end

  // write subordinate, with W bursts matched to AWs in order whichever handshake comes first,
  // and B only for bursts that have both
  logic [AQ_DEPTH-1:0][AXI_LEN_W-1:0] aq_len;
  logic [AQ_PTR_W-1:0] aq_head;
  logic [AQ_PTR_W-1:0] aq_tail;
  logic [AQ_PTR_W:0] aw_open;
  logic [1:0] w_ahead;
  logic [AQ_PTR_W:0] writes;
  logic [AQ_PTR_W:0] b_owed;
  logic [AXI_LEN_W-1:0] w_beat;
  logic [AXI_LEN_W-1:0] w_burst_len;
  logic aq_push;
  logic aq_pop;
  logic b_new;
  logic b_hold;
  logic [1:0] b_resp_hold;

  assign axi.awready = pick.aw_ready;
  assign axi.wready = pick.w_ready;
  assign axi.bvalid = (b_owed != '0) && (b_hold || pick.b_valid);
  assign axi.bresp = b_hold ? b_resp_hold : pick.b_resp;
  assign axi.bid = '0;

  // an AW waits in the queue for its W burst unless that burst has already ended or ends now
  assign aq_push = aw_take && (w_ahead == '0) && !(w_end && (aw_open == '0));
  assign aq_pop = w_end && (aw_open != '0);
  assign b_new = aw_take && (w_end || (w_ahead != '0)) || w_end && (aw_open != '0);
  assign w_burst_len = (aw_open != '0) ? aq_len[aq_head] : axi.awlen;

  always_ff @(posedge clk) begin
    if (aq_push) begin
      aq_len[aq_tail] <= axi.awlen;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aq_head <= '0;
      aq_tail <= '0;
      aw_open <= '0;
      w_ahead <= '0;
      writes <= '0;
      b_owed <= '0;
      w_beat <= '0;
      b_hold <= 1'b0;
      b_resp_hold <= '0;
    end else begin
      if (aq_push) begin
        aq_tail <= aq_tail + 1'b1;
      end
      if (aq_pop) begin
        aq_head <= aq_head + 1'b1;
      end
      aw_open <= aw_open + (AQ_PTR_W + 1)'(aq_push) - (AQ_PTR_W + 1)'(aq_pop);
      if (aw_take && (w_ahead != '0) && !w_end) begin
        w_ahead <= w_ahead - 1'b1;
      end else if (w_end && (aw_open == '0) && !aw_take && (w_ahead != '1)) begin
        w_ahead <= w_ahead + 1'b1;
      end
      writes <= writes + (AQ_PTR_W + 1)'(aw_take) - (AQ_PTR_W + 1)'(b_take);
      b_owed <= b_owed + (AQ_PTR_W + 1)'(b_new) - (AQ_PTR_W + 1)'(b_take);
      if (w_take) begin
        w_beat <= axi.wlast ? '0 : w_beat + 1'b1;
      end
      b_hold <= axi.bvalid && !axi.bready;
      b_resp_hold <= axi.bresp;
    end
  end

  // output buffer, answering every read after at least one cycle
  logic [4:0] obuf_owed;

  assign obuf.req_ready = pick.obuf_ready;
  assign obuf.rsp_valid = (obuf_owed != '0) && pick.obuf_rsp;
  assign obuf.rsp_data = {8{pick.obuf_data}};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      obuf_owed <= '0;
    end else begin
      obuf_owed <= obuf_owed + 5'(obuf_take) - 5'(obuf.rsp_valid);
    end
  end

  // fill sinks
  logic [CLIENTS-1:0] fill_valid;
  logic [CLIENTS-1:0] fill_ready;
  logic [CLIENTS-1:0][STORE_AW-1:0] fill_addr;
  logic [CLIENTS-1:0] fill_line_end;
  logic [CLIENTS-1:0] fill_req_end;
  logic [CLIENTS-1:0][LAYER_W-1:0] fill_layer;

  assign fill_act.ready = pick.fill_ready[CLIENT_ACT];
  assign fill_wgt.ready = pick.fill_ready[CLIENT_WGT];
  assign fill_param.ready = pick.fill_ready[CLIENT_PARAM];
  assign fill_valid = {fill_param.valid, fill_wgt.valid, fill_act.valid};
  assign fill_ready = {fill_param.ready, fill_wgt.ready, fill_act.ready};
  assign fill_addr = {fill_param.addr, fill_wgt.addr, fill_act.addr};
  assign fill_line_end = {fill_param.line_end, fill_wgt.line_end, fill_act.line_end};
  assign fill_req_end = {fill_param.req_end, fill_wgt.req_end, fill_act.req_end};
  assign fill_layer = {fill_param.layer, fill_wgt.layer, fill_act.layer};

  // read requests, held until taken, at most two in flight
  typedef struct packed {
    logic live;
    logic merged;
    logic [SEQ_W-1:0] seq;
    client_e client;
    logic [LAYER_W-1:0] layer;
    logic [STORE_AW-1:0] dest;
    logic [STORE_AW-1:0] store_step;
    logic [CNT_W-1:0] row_words;
    logic [ROWS_W-1:0] rows;
    logic [CNT_W-1:0] col;
    logic [ROWS_W-1:0] row;
    logic [STORE_AW-1:0] row_start;
    logic [CNT_W-1:0] beats;
    logic [CNT_W-1:0] ar_beats;
  } rd_slot_t;

  rd_slot_t [RD_SLOTS-1:0] rd_slot;
  logic [SEQ_W-1:0] rd_seq;
  logic rd_hold;
  rd_req_t rd_held;
  rd_req_t rd_new;
  logic rd_room;

  always_comb begin
    rd_new = '0;
    rd_new.client = (pick.rd_client == 2'd3) ? CLIENT_ACT : client_e'(pick.rd_client);
    rd_new.layer = LAYER_W'(pick.rd_layer);
    rd_new.base = ADDR_W'(pick.rd_base) + (pick.rd_near ? NEAR_PAGE : '0);
    rd_new.row_bytes = ROW_BYTES_W'(pick.rd_row_bytes) + 1'b1;
    rd_new.rows = ROWS_W'(pick.rd_rows) + 1'b1;
    rd_new.pitch = pick.rd_merged ? ADDR_W'(rd_new.row_bytes) : ADDR_W'(pick.rd_pitch);
    rd_new.dest = STORE_AW'(pick.rd_dest);
    rd_new.store_step = STORE_AW'(words_of(rd_new.row_bytes)) + STORE_AW'({pick.rd_gap, 1'b0});
  end

`ifdef GW_FV_SQUASH
  assign rd_room = 1'b1;
`else
  assign rd_room = !rd_slot[rd_seq[0]].live;
`endif

`ifdef GW_FV_WRITE_ONLY
  assign rd_req.valid = 1'b0;
`else
  assign rd_req.valid = rd_hold || pick.rd_valid && rd_room;
`endif
  assign rd_req.req = rd_hold ? rd_held : rd_new;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_hold <= 1'b0;
      rd_held <= '0;
    end else begin
      rd_hold <= rd_req.valid && !rd_req.ready;
      rd_held <= rd_req.req;
    end
  end

  // write requests, held until taken, at most two awaiting done
  typedef struct packed {
    logic [CNT_W-1:0] beats;
    logic [CNT_W-1:0] bytes;
    logic across;
    logic merged;
    logic [BANK_W-1:0] bank;
    logic [OBUF_LAW-1:0] word;
    logic [CNT_W-1:0] row_words;
    logic [ROWS_W-1:0] rows;
    logic [CNT_W-1:0] row_bytes;
    logic [LANE_W-1:0] lane;
    logic [LANE_W-1:0] pitch_lane;
  } wr_slot_t;

  wr_slot_t [WR_SLOTS-1:0] wr_slot;
  logic [SEQ_W-1:0] wr_seq;
  logic [SEQ_W-1:0] src_seq;
  logic [SEQ_W-1:0] done_seq;
  logic [SEQ_W-1:0] aw_seq;
  logic [SEQ_W-1:0] w_seq;
  logic [CNT_W-1:0] aw_beats;
  logic [CNT_W-1:0] w_beats;
  logic [CNT_W-1:0] w_bytes;
  logic [CNT_W-1:0] w_col;
  logic [LANE_W-1:0] w_shift;
  logic wr_hold;
  wr_req_t wr_held;
  wr_req_t wr_new;
  logic wr_held_across;

  // a request across banks ends at the last bank at most, so its first bank is pulled down
  always_comb begin
    wr_new = '0;
    wr_new.layer = LAYER_W'(pick.wr_layer);
    wr_new.base = ADDR_W'(pick.wr_base) + (pick.wr_near ? NEAR_PAGE : '0);
    wr_new.row_bytes = ROW_BYTES_W'(pick.wr_row_bytes) + 1'b1;
    wr_new.rows = ROWS_W'(pick.wr_rows) + 1'b1;
    wr_new.pitch = pick.wr_merged ? ADDR_W'(wr_new.row_bytes) : ADDR_W'(pick.wr_pitch);
    wr_new.src = pick.wr_src;
    if (pick.wr_across
        && (32'(pick.wr_src[OBUF_AW-1:OBUF_LAW]) + 32'(wr_new.rows) > OBUF_BANKS)) begin
      wr_new.src[OBUF_AW-1:OBUF_LAW] = BANK_W'(OBUF_BANKS - 32'(wr_new.rows));
    end
  end

`ifdef GW_FV_READ_ONLY
  assign wr_req.valid = 1'b0;
`else
  assign wr_req.valid = wr_hold || pick.wr_valid && (SEQ_W'(wr_seq - done_seq) < SEQ_W'(WR_SLOTS));
`endif
  assign wr_req.req = wr_hold ? wr_held : wr_new;
  assign wr_req.across = wr_hold ? wr_held_across : pick.wr_across;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_hold <= 1'b0;
      wr_held <= '0;
      wr_held_across <= 1'b0;
    end else begin
      wr_hold <= wr_req.valid && !wr_req.ready;
      wr_held <= wr_req.req;
      wr_held_across <= wr_req.across;
    end
  end

  // read request bookkeeping
  logic [RD_SLOTS-1:0] rd_older;
  logic [CLIENTS-1:0] fill_take;
  logic [CLIENTS-1:0] fill_found;
  logic [CLIENTS-1:0][0:0] fill_slot;
  logic ar_found;
  logic [0:0] ar_slot;

  for (genvar s = 0; s < RD_SLOTS; s++) begin : g_rd_age
    assign rd_older[s] = rd_slot[s].live && (!rd_slot[1-s].live
        || (SEQ_W'(rd_slot[1-s].seq - rd_slot[s].seq) < SEQ_W'(RD_SLOTS)));
  end

  // a word goes to the oldest request of its client, a burst to the oldest still issuing
  always_comb begin
    for (int c = 0; c < CLIENTS; c++) begin
      fill_take[c] = fill_valid[c] && fill_ready[c];
      fill_found[c] = 1'b0;
      fill_slot[c] = '0;
      for (int s = 0; s < RD_SLOTS; s++) begin
        if (rd_slot[s].live && (rd_slot[s].client == client_e'(c))
            && (!fill_found[c] || rd_older[s])) begin
          fill_found[c] = 1'b1;
          fill_slot[c] = 1'(s);
        end
      end
    end
    ar_found = 1'b0;
    ar_slot = '0;
    for (int s = 0; s < RD_SLOTS; s++) begin
      if (rd_slot[s].live && (rd_slot[s].ar_beats != rd_slot[s].beats)
          && (!ar_found || rd_older[s])) begin
        ar_found = 1'b1;
        ar_slot = 1'(s);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_seq  <= '0;
      rd_slot <= '0;
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        if (fill_take[c] && fill_found[c]) begin
          if (rd_slot[fill_slot[c]].col + 1'b1 == rd_slot[fill_slot[c]].row_words) begin
            rd_slot[fill_slot[c]].col <= '0;
            rd_slot[fill_slot[c]].row <= rd_slot[fill_slot[c]].row + 1'b1;
            rd_slot[fill_slot[c]].row_start <= rd_slot[fill_slot[c]].row_start
                + rd_slot[fill_slot[c]].store_step;
          end else begin
            rd_slot[fill_slot[c]].col <= rd_slot[fill_slot[c]].col + 1'b1;
          end
          if (fill_req_end[c]) begin
            rd_slot[fill_slot[c]].live <= 1'b0;
          end
        end
      end
      if (ar_take && ar_found) begin
        rd_slot[ar_slot].ar_beats <= rd_slot[ar_slot].ar_beats + CNT_W'(axi.arlen) + 1'b1;
      end
      if (rd_accept) begin
        rd_seq <= rd_seq + 1'b1;
        rd_slot[rd_seq[0]].live <= 1'b1;
        rd_slot[rd_seq[0]].seq <= rd_seq;
        rd_slot[rd_seq[0]].merged <= (rd_req.req.pitch == ADDR_W'(rd_req.req.row_bytes));
        rd_slot[rd_seq[0]].client <= rd_req.req.client;
        rd_slot[rd_seq[0]].layer <= rd_req.req.layer;
        rd_slot[rd_seq[0]].dest <= rd_req.req.dest;
        rd_slot[rd_seq[0]].store_step <= rd_req.req.store_step;
        rd_slot[rd_seq[0]].row_words <= words_of(rd_req.req.row_bytes);
        rd_slot[rd_seq[0]].rows <= rd_req.req.rows;
        rd_slot[rd_seq[0]].col <= '0;
        rd_slot[rd_seq[0]].row <= '0;
        rd_slot[rd_seq[0]].row_start <= '0;
        rd_slot[rd_seq[0]].beats <= beats_of(
            rd_req.req.base, rd_req.req.row_bytes, rd_req.req.rows, rd_req.req.pitch
        );
        rd_slot[rd_seq[0]].ar_beats <= '0;
      end
    end
  end

  // write request bookkeeping
  logic [CNT_W-1:0] aw_expect;
  logic [CNT_W-1:0] w_expect;
  logic [CNT_W-1:0] w_bytes_expect;
  logic aw_req_end;
  logic w_req_end;
  logic [LANE_W-1:0] w_lane;
  logic [CNT_W-1:0] w_len;
  logic w_row_end;
  logic [AXI_STRB_W-1:0] w_strb_expect;

  assign aw_expect = wr_slot[aw_seq[0]].beats;
  assign w_expect = wr_slot[w_seq[0]].beats;
  assign w_bytes_expect = wr_slot[w_seq[0]].bytes;
  assign aw_req_end = (aw_beats + CNT_W'(axi.awlen) + 1'b1 == aw_expect);
  assign w_req_end = (w_beats + 1'b1 == w_expect);

  // strobes expected on this beat, from the row's first byte lane and length
  assign w_lane = wr_slot[w_seq[0]].lane + w_shift;
  assign w_len = wr_slot[w_seq[0]].merged ? wr_slot[w_seq[0]].bytes
      : wr_slot[w_seq[0]].row_bytes;
  assign w_row_end = (32'(w_col) == (32'(w_lane) + 32'(w_len) - 1) >> LANE_W);

  always_comb begin
    for (int b = 0; b < AXI_STRB_W; b++) begin
      w_strb_expect[b] = (32'({w_col, LANE_W'(b)}) >= 32'(w_lane))
          && (32'({w_col, LANE_W'(b)}) < 32'(w_lane) + 32'(w_len));
    end
  end

  always_ff @(posedge clk) begin
    if (wr_accept) begin
      wr_slot[wr_seq[0]].beats <= beats_of(
          wr_req.req.base, wr_req.req.row_bytes, wr_req.req.rows, wr_req.req.pitch
      );
      wr_slot[wr_seq[0]].bytes <= bytes_of(wr_req.req.row_bytes, wr_req.req.rows);
      wr_slot[wr_seq[0]].across <= wr_req.across;
      wr_slot[wr_seq[0]].merged <= (wr_req.req.pitch == ADDR_W'(wr_req.req.row_bytes));
      wr_slot[wr_seq[0]].bank <= wr_req.req.src[OBUF_AW-1:OBUF_LAW];
      wr_slot[wr_seq[0]].word <= wr_req.req.src[OBUF_LAW-1:0];
      wr_slot[wr_seq[0]].row_words <= words_of(wr_req.req.row_bytes);
      wr_slot[wr_seq[0]].rows <= wr_req.req.rows;
      wr_slot[wr_seq[0]].row_bytes <= CNT_W'(wr_req.req.row_bytes);
      wr_slot[wr_seq[0]].lane <= wr_req.req.base[LANE_W-1:0];
      wr_slot[wr_seq[0]].pitch_lane <= wr_req.req.pitch[LANE_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_seq <= '0;
      src_seq <= '0;
      done_seq <= '0;
      aw_seq <= '0;
      w_seq <= '0;
      aw_beats <= '0;
      w_beats <= '0;
      w_bytes <= '0;
      w_col <= '0;
      w_shift <= '0;
    end else begin
      if (wr_accept) begin
        wr_seq <= wr_seq + 1'b1;
      end
      if (wr_req.src_done) begin
        src_seq <= src_seq + 1'b1;
      end
      if (wr_req.done) begin
        done_seq <= done_seq + 1'b1;
      end
      if (aw_take) begin
        if (aw_req_end) begin
          aw_seq   <= aw_seq + 1'b1;
          aw_beats <= '0;
        end else begin
          aw_beats <= aw_beats + CNT_W'(axi.awlen) + 1'b1;
        end
      end
      if (w_take) begin
        if (w_req_end) begin
          w_seq   <= w_seq + 1'b1;
          w_beats <= '0;
          w_bytes <= '0;
          w_col   <= '0;
          w_shift <= '0;
        end else begin
          w_beats <= w_beats + 1'b1;
          w_bytes <= w_bytes + ones(axi.wstrb);
          if (w_row_end) begin
            w_col   <= '0;
            w_shift <= w_shift + wr_slot[w_seq[0]].pitch_lane;
          end else begin
            w_col <= w_col + 1'b1;
          end
        end
      end
    end
  end

  // buffer reads, walked row by row through the request being read
  logic [SEQ_W-1:0] read_seq;
  logic [CNT_W-1:0] read_col;
  logic [ROWS_W-1:0] read_row;
  logic [OBUF_LAW-1:0] read_words;
  logic read_row_end;
  logic read_req_end;
  logic [BANK_W-1:0] read_bank;
  logic [OBUF_LAW-1:0] read_word;

  assign read_row_end = (read_col + 1'b1 == wr_slot[read_seq[0]].row_words);
  assign read_req_end = read_row_end && (read_row + 1'b1 == wr_slot[read_seq[0]].rows);
  assign read_bank = wr_slot[read_seq[0]].bank
      + (wr_slot[read_seq[0]].across ? BANK_W'(read_row) : '0);
  assign read_word = wr_slot[read_seq[0]].word
      + (wr_slot[read_seq[0]].across ? OBUF_LAW'(read_col) : read_words);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_seq <= '0;
      read_col <= '0;
      read_row <= '0;
      read_words <= '0;
    end else if (obuf_take) begin
      if (read_req_end) begin
        read_seq <= read_seq + 1'b1;
        read_col <= '0;
        read_row <= '0;
        read_words <= '0;
      end else begin
        read_words <= read_words + 1'b1;
        if (read_row_end) begin
          read_col <= '0;
          read_row <= read_row + 1'b1;
        end else begin
          read_col <= read_col + 1'b1;
        end
      end
    end
  end

  // internal views of the engine's own burst counts
  logic [$clog2(RD_OUTSTANDING+1)-1:0] rd_outstanding;
  logic [$clog2(WR_OUTSTANDING+1)-1:0] wr_outstanding;
  logic track_valid;
  logic track_marker;
  logic [ADDR_W-LANE_W-1:0] track_addr;

  assign rd_outstanding = dut.u_rd.u_burst.outstanding;
  assign wr_outstanding = dut.u_wr.u_resp.outstanding;
  assign track_valid = dut.u_rd.track_valid;
  assign track_marker = dut.u_rd.track.marker;
  assign track_addr = dut.u_rd.track.addr;

  // property terms
  logic ar_in_page;
  logic aw_in_page;
  logic r_owned;
  logic w_owned;
  logic w_last_ok;
  logic rd_count_ok;
  logic wr_count_ok;
  logic wr_slots_ok;
  logic w_ahead_ok;
  logic w_paired_ok;
  logic writes_split_ok;
  logic src_owned;
  logic done_owned;
  logic ar_in_request;
  logic aw_in_request;
  logic w_request_ok;
  logic w_strb_ok;
  logic w_bytes_ok;
  logic done_after_data;
  logic obuf_addr_ok;
  logic src_after_reads;
  logic rd_idle_ok;
  logic rd_idle_clean;
  logic wr_idle_ok;
  logic [CLIENTS-1:0] fill_owned;
  logic [CLIENTS-1:0] fill_addr_ok;
  logic [CLIENTS-1:0] fill_line_ok;
  logic [CLIENTS-1:0] fill_end_ok;
  logic [CLIENTS-1:0] fill_layer_ok;

  assign ar_in_page = 32'(axi.araddr[LANE_W+:PAGE_BEAT_W]) + 32'(axi.arlen) < PAGE_BYTES / AXI_STRB_W;
  assign aw_in_page = 32'(axi.awaddr[LANE_W+:PAGE_BEAT_W]) + 32'(axi.awlen) < PAGE_BYTES / AXI_STRB_W;

  // beat conservation on the read side
  assign r_owned = (reads != '0) && track_valid && !track_marker
      && (ADDR_KEEP_W'({track_addr, LANE_W'(0)}) == rq_addr[rq_head]);
  assign rd_count_ok = (32'(reads) <= RD_OUTSTANDING)
      && (32'(rd_outstanding) == 32'(reads) + 32'(axi.arvalid));
  assign ar_in_request = ar_found
      && (32'(rd_slot[ar_slot].ar_beats) + 32'(axi.arlen) + 1 <= 32'(rd_slot[ar_slot].beats));

  // beat conservation on the write side, with a W beat owned by an accepted AW still short of
  // its W burst, or else by the AW on offer while no W burst has gone ahead of it
  assign w_owned = (aw_open != '0) || axi.awvalid && (w_ahead == '0);
  assign w_last_ok = (axi.wlast == (w_beat == w_burst_len));
  assign wr_count_ok = (32'(writes) <= WR_OUTSTANDING)
      && (32'(wr_outstanding) == 32'(writes) + 32'(axi.awvalid));

  // slots and the split of accepted bursts, which make the burst count inductive
  assign wr_slots_ok = (32'(wr_outstanding) <= WR_OUTSTANDING);
  assign writes_split_ok = (32'(writes) == 32'(aw_open) + 32'(b_owed));
  assign w_paired_ok = (aw_open == '0) || (w_ahead == '0);

  // W at most one burst ahead of the AW handshakes
  assign w_ahead_ok = (w_ahead == '0) || (w_ahead == 2'd1) && (aw_open == '0) && axi.awvalid;

  assign aw_in_request = (aw_seq != wr_seq)
      && (32'(aw_beats) + 32'(axi.awlen) + 1 <= 32'(aw_expect));
  assign w_request_ok = (w_seq != wr_seq) && (!w_req_end || axi.wlast);
  assign w_strb_ok = (w_seq != wr_seq) && (axi.wstrb == w_strb_expect);
  assign w_bytes_ok = (w_seq != wr_seq)
      && (!w_req_end || (w_bytes + ones(axi.wstrb) == w_bytes_expect));

  // one src_done and one done per request
  assign src_owned = (src_seq != wr_seq);
  assign done_owned = (done_seq != wr_seq);
  assign done_after_data = (SEQ_W'(w_seq - done_seq) != '0);

  // buffer words read at the request's own bank and word, src_done only after the last
  assign obuf_addr_ok = (read_seq != wr_seq) && (obuf.req_addr == {read_bank, read_word});
  assign src_after_reads = (read_seq != src_seq);

  // nothing left over when an engine reports idle
  assign rd_idle_ok = (reads == '0) && !axi.arvalid;
  assign rd_idle_clean = !rd_slot[0].live && !rd_slot[1].live;
  assign wr_idle_ok = (writes == '0) && (aw_open == '0) && (w_ahead == '0) && (b_owed == '0)
      && !axi.awvalid && !axi.wvalid && (src_seq == wr_seq) && (done_seq == wr_seq);

  // words delivered per read request
  for (genvar c = 0; c < CLIENTS; c++) begin : g_fill_terms
    assign fill_owned[c] = fill_found[c];
    assign fill_addr_ok[c] = (fill_addr[c] == rd_slot[fill_slot[c]].dest
        + rd_slot[fill_slot[c]].row_start + STORE_AW'(rd_slot[fill_slot[c]].col));
    assign fill_line_ok[c] = (fill_line_end[c]
        == (rd_slot[fill_slot[c]].col + 1'b1 == rd_slot[fill_slot[c]].row_words));
    assign fill_end_ok[c] = (fill_req_end[c] == (fill_line_end[c]
        && (rd_slot[fill_slot[c]].row + 1'b1 == rd_slot[fill_slot[c]].rows)))
        && (!fill_req_end[c] || rd_slot[fill_slot[c]].ar_beats == rd_slot[fill_slot[c]].beats);
    assign fill_layer_ok[c] = (fill_layer[c] == rd_slot[fill_slot[c]].layer);
  end

`ifdef FORMAL
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assume property (@(posedge clk) started || !rst_n);

  // scenarios that the bounded proofs must reach: a two-row request with a row per burst
  // whose last word is stored, a write request reported done, and two-row write requests
  // across banks read, written to their last W beat, and reported done
  logic [CLIENTS-1:0] two_row_end;

  for (genvar c = 0; c < CLIENTS; c++) begin : g_two_row
    assign two_row_end[c] = fill_take[c] && fill_found[c] && fill_req_end[c]
        && (rd_slot[fill_slot[c]].rows == ROWS_W'(2)) && !rd_slot[fill_slot[c]].merged;
  end

`ifdef GW_FV_REACH_READ
  cover property (@(posedge clk) rst_n && (two_row_end != '0));
`endif
`ifdef GW_FV_REACH_WRITE
  cover property (@(posedge clk) rst_n && wr_req.done);
  cover property (@(posedge clk) rst_n && w_take && (aw_open == '0) && !aw_take);
  cover property (@(posedge clk) rst_n && w_end && (aw_open == '0) && !aw_take);
  cover property (@(posedge clk) rst_n && wr_req.src_done && wr_slot[src_seq[0]].across
      && (wr_slot[src_seq[0]].rows == ROWS_W'(2)));
  cover property (@(posedge clk) rst_n && w_take && w_req_end && wr_slot[w_seq[0]].across
      && wr_slot[w_seq[0]].merged && (wr_slot[w_seq[0]].rows == ROWS_W'(2)));
`endif
`ifdef GW_FV_REACH_ACROSS
  cover property (@(posedge clk) rst_n && wr_req.done && wr_slot[done_seq[0]].across
      && (wr_slot[done_seq[0]].rows == ROWS_W'(2)));
  cover property (@(posedge clk) rst_n && wr_req.done && wr_slot[done_seq[0]].across
      && wr_slot[done_seq[0]].merged && (wr_slot[done_seq[0]].rows == ROWS_W'(2)));
`endif

`ifdef GW_FV_AR_PAGE
  assert property (@(posedge clk) !rst_n || !axi.arvalid || ar_in_page);
`endif

`ifdef GW_FV_READ_COUNT
  assert property (@(posedge clk) !rst_n || rd_count_ok);
  assert property (@(posedge clk) !rst_n || !ctl.rd_idle || rd_idle_ok);
`endif

`ifdef GW_FV_WRITE_COUNT
  assert property (@(posedge clk) !rst_n || wr_count_ok);
  assert property (@(posedge clk) !rst_n || wr_slots_ok && writes_split_ok && w_paired_ok);
`endif

`ifdef GW_FV_READ
  // read engine
  assert property (@(posedge clk) !rst_n || !axi.arvalid || ar_in_page);
  assert property (@(posedge clk) !rst_n || !r_take || r_owned);
  assert property (@(posedge clk) !rst_n || rd_count_ok);
  assert property (@(posedge clk) !rst_n || !ctl.rd_idle || rd_idle_ok);
`ifndef GW_FV_SQUASH
  assert property (@(posedge clk) !rst_n || !ar_take || ar_in_request);
  assert property (@(posedge clk) !rst_n || !ctl.rd_idle || rd_idle_clean);
  for (genvar c = 0; c < CLIENTS; c++) begin : g_fill_formal
    assert property (@(posedge clk) !rst_n || !fill_valid[c] || fill_owned[c]
        && fill_addr_ok[c] && fill_line_ok[c] && fill_end_ok[c] && fill_layer_ok[c]);
  end
`endif
`endif

`ifdef GW_FV_WRITE
  // write engine
  assert property (@(posedge clk) !rst_n || !axi.awvalid || aw_in_page);
  assert property (@(posedge clk) !rst_n || !axi.wvalid || w_owned && w_last_ok);
  assert property (@(posedge clk) !rst_n || wr_count_ok);
  assert property (@(posedge clk) !rst_n || wr_slots_ok && writes_split_ok && w_ahead_ok);
  assert property (@(posedge clk) !rst_n || !wr_req.src_done || src_owned);
  assert property (@(posedge clk) !rst_n || !wr_req.done || done_owned);
  assert property (@(posedge clk) !rst_n || !ctl.wr_idle || wr_idle_ok);
`ifndef GW_FV_SQUASH
  assert property (@(posedge clk) !rst_n || !aw_take || aw_in_request);
  assert property (@(posedge clk) !rst_n || !w_take || w_request_ok);
  assert property (@(posedge clk) !rst_n || !wr_req.done || done_after_data);
  assert property (@(posedge clk) !rst_n || !obuf_take || obuf_addr_ok);
  assert property (@(posedge clk) !rst_n || !wr_req.src_done || src_after_reads);
`endif
`endif

`ifdef GW_FV_WRITE_STROBES
  assert property (@(posedge clk) !rst_n || !w_take || w_strb_ok);
`endif

`ifdef GW_FV_WRITE_BYTES
  assert property (@(posedge clk) !rst_n || !w_take || w_bytes_ok);
`endif
`else
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // traffic seen, so that a quiet run is noticed
  int rd_requests;
  int wr_requests;
  int words;
  int dones;
  int across_dones;
  int merged_dones;

  always_ff @(posedge clk) begin
    rd_requests <= rd_requests + 32'(rd_accept);
    wr_requests <= wr_requests + 32'(wr_accept);
    words <= words + 32'($countones(fill_valid & fill_ready));
    dones <= dones + 32'(wr_req.done);
    across_dones <= across_dones + 32'(wr_req.done && wr_slot[done_seq[0]].across);
    merged_dones <= merged_dones + 32'(wr_req.done && wr_slot[done_seq[0]].across
        && wr_slot[done_seq[0]].merged && (wr_slot[done_seq[0]].rows > ROWS_W'(1)));
  end

  final begin
    $display("read requests %0d, fill words %0d, write requests %0d, write done %0d",
             rd_requests, words, wr_requests, dones);
    $display("write requests across banks done %0d, of them merged %0d", across_dones,
             merged_dones);
    if (merged_dones == 0) begin
      $error("no merged write request across banks was completed");
    end
  end

  // read engine
  assert property (r_take |-> r_owned);
  assert property (rd_count_ok);
  assert property (ctl.rd_idle |-> rd_idle_ok);
`ifndef GW_FV_SQUASH
  assert property (ar_take |-> ar_in_request);
  assert property (ctl.rd_idle |-> rd_idle_clean);
  for (genvar c = 0; c < CLIENTS; c++) begin : g_fill_sim
    assert property (fill_valid[c] |-> fill_owned[c] && fill_addr_ok[c] && fill_line_ok[c]
        && fill_end_ok[c] && fill_layer_ok[c]);
  end
`endif

  // write engine
  assert property (axi.awvalid |-> aw_in_page);
  assert property (axi.wvalid |-> w_owned && w_last_ok);
  assert property (wr_count_ok);
  assert property (wr_slots_ok && writes_split_ok && w_ahead_ok);
  assert property (wr_req.src_done |-> src_owned);
  assert property (wr_req.done |-> done_owned);
  assert property (ctl.wr_idle |-> wr_idle_ok);
`ifndef GW_FV_SQUASH
  assert property (aw_take |-> aw_in_request);
  assert property (w_take |-> w_request_ok);
  assert property (w_take |-> w_strb_ok);
  assert property (w_take |-> w_bytes_ok);
  assert property (wr_req.done |-> done_after_data);
  assert property (obuf_take |-> obuf_addr_ok);
  assert property (wr_req.src_done |-> src_after_reads);
`endif
`endif

endmodule
