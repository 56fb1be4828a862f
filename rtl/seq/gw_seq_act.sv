module gw_seq_act
  import gw_pkg::*;
  import gw_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // plans
    input plan_t [PLANS-1:0] plans,
    input logic [PLANS-1:0] read_go,
    input slice_t [PLANS-1:0][PLANS-1:0] slices,
    input logic [PLANS-1:0] alloc,
    input logic [LAYER_W-1:0] next_layer,
    input logic [QUEUE_DEPTH-1:0] squash,

    // producer row watermark
    output logic [WM_GROUP_W-1:0] chain_group,
    input logic [LAYER_W-1:0] wm_layer,
    input logic wm_valid,
    input logic [MAP_W-1:0] wm_rows,

    // line requests
    output logic req_valid,
    output rd_req_t req,
    input logic req_ack,

    // end of a layer's requests
    output logic layer_end,
    output logic [PLAN_W-1:0] layer_end_plan,
    output logic [COUNT_W-1:0] issued,

    // arrival and release
    input logic line_end,
    input logic free_valid,
    input logic [ACT_AW:0] free_words,

    // tiles ready for compute
    output logic [COUNT_W-1:0] tiles_ready,
    output logic [  MAP_W-1:0] ready_rows
);

  typedef enum logic [3:0] {
    A_IDLE,
    A_BAND,
    A_BAND_WAIT,
    A_TILE,
    A_ALLOC,
    A_RUN,
    A_REQ,
    A_NEXT_RUN,
    A_NEXT_TILE,
    A_NEXT_BAND,
    A_END
  } state_e;

  typedef struct packed {
    logic [COUNT_W-1:0] lines;
    logic [MAP_W-1:0] rows;
    logic last;
  } milestone_t;

  localparam int MS_W = $bits(milestone_t);

  // channels of one row-wise request, and the piece a longer row is cut into
  localparam int ROWS_MAX = 2 ** ROWS_W - 1;
  localparam int PIECE_SHIFT = ROWS_W - 1;
  localparam int PIECE_CHANS = 2 ** PIECE_SHIFT;

  state_e state;
  logic [LAYER_W-1:0] cur;
  // each walker reads its own fields of the plan
  /* verilator lint_off UNUSEDSIGNAL */
  plan_t p;
  /* verilator lint_on UNUSEDSIGNAL */
  logic is_1x1;
  logic is_dw;
  logic block_mode;

  // loop state
  logic [MAP_W-1:0] band_first;
  logic [GROUP_W-1:0] rep;
  logic [CH_W-1:0] block_first;
  logic [CH_W-1:0] rep_end;
  logic [CH_W-1:0] block_count;
  logic [CH_W-1:0] chan;
  logic [MAP_W-1:0] run_first;
  logic [RUN_W-1:0] run_len;
  logic [RUN_W-1:0] ramp_rows;
  logic [ADDR_W-1:0] ramp_pitch;
  logic [ACT_AW-1:0] ramp_words;
  logic [MAP_W:0] run_need;
  logic tile_later;
  logic [CH_W-1:0] tile_last;

  // row-wise fetch of a tile, one request per input row of a run
  logic chan_rows;
  logic row_wise;
  logic row_marks;
  logic [RUN_W-1:0] run_row;
  logic [CH_W-1:0] row_chans;
  logic row_split;
  logic [ROWS_W-1:0] req_lines;
  logic [ADDR_W-1:0] row_addr;
  logic [ACT_AW-1:0] row_dest;

  // addresses
  logic [ADDR_W-1:0] band_addr;
  logic [ADDR_W-1:0] block_addr;
  logic [ADDR_W-1:0] run_addr;
  logic [ADDR_W-1:0] chan_addr;
  logic [ACT_AW-1:0] run_dest;
  logic [ACT_AW-1:0] chan_dest;
  logic [ACT_AW:0] wr_ptr;
  logic [ACT_AW:0] free_ptr;
  logic [ACT_AW:0] used;

  // band geometry, of which lines need only the tile rows
  logic band_start;
  logic band_done;
  logic [MAP_W-1:0] tile_first;
  logic [MAP_W-1:0] tile_rows;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MAP_W-1:0] band_rows;
  logic signed [SIGNED_ROW_W-1:0] band_top;
  /* verilator lint_on UNUSEDSIGNAL */

  // counts
  logic [COUNT_W-1:0] lines_issued;
  logic [COUNT_W-1:0] lines_arrived;

  // milestones
  logic ms_push;
  milestone_t ms_in;
  logic ms_ready;
  logic ms_valid;
  milestone_t ms_out;
  logic ms_pop;
  logic [MS_W-1:0] ms_out_bits;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(MILESTONES+1)-1:0] ms_count;  // the walker checks in_ready instead
  /* verilator lint_on UNUSEDSIGNAL */

  // producer of the next line's channel
  logic [CH_W-1:0] chan_index;
  logic first_found;
  logic [PLAN_W-1:0] first_plan;
  logic [WM_GROUP_W-1:0] first_group;
  logic next_found;
  logic [PLAN_W-1:0] next_plan;
  logic [WM_GROUP_W-1:0] next_group;
  logic gate_on;
  logic [PLAN_W-1:0] gate_plan;
  logic [LAYER_W-1:0] gate_layer;
  logic gate_live;
  logic tile_shared;
  logic tile_found;
  logic [PLAN_W-1:0] tile_plan;
  logic [WM_GROUP_W-1:0] tile_group;
  logic tile_gate_on;
  logic [PLAN_W-1:0] tile_gate_plan;
  logic [WM_GROUP_W-1:0] tile_gate_group;

  logic chain_ok;
  logic halt;
  logic load;
  logic run_last_chan;
  logic run_last_row;
  logic run_last;
  logic ms_due;
  logic [MAP_W-1:0] ms_rows;

  assign p = plans[cur[PLAN_W-1:0]];
  assign is_1x1 = (p.kernel == KERNEL_1X1);
  assign is_dw = (p.kernel == KERNEL_DW3X3);
  assign block_mode = is_dw || (p.block_chans != p.in_channels);
  assign chan_rows = (p.in_ch_pitch == ADDR_W'(p.in_width));
  assign halt = squash[cur];
  assign used = wr_ptr - free_ptr;

  gw_seq_band u_band (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .start(band_start),
      .plan(p),
      .first_row(band_first),
      .done(band_done),
      .rows(band_rows),
      .tile_first(tile_first),
      .tile_rows(tile_rows),
      .top(band_top)
  );

  assign band_start = (state == A_BAND);

  // youngest older layer that writes a channel, and its output group
  // verilog_format: off
  function automatic void find_producer(
      input slice_t [PLANS-1:0] row,
      input logic [PLAN_W-1:0] self,
      input logic [CH_W-1:0] channel,
      output logic found,
      output logic [PLAN_W-1:0] producer,
      output logic [WM_GROUP_W-1:0] group
  );
  // verilog_format: on
    found = 1'b0;
    producer = '0;
    group = '0;
    for (int age = PLANS - 1; age >= 1; age--) begin
      logic [PLAN_W-1:0] index;
      index = self - PLAN_W'(age);
      if (row[index].on && channel >= row[index].lo && channel < row[index].hi) begin
        found = 1'b1;
        producer = index;
        group = WM_GROUP_W'(OFFSET_W'(channel >> GROUP_SHIFT) + row[index].offset);
      end
    end
  endfunction

  // the one producer and group of every gated channel of a tile, if there is one
  // verilog_format: off
  function automatic void find_tile_producer(
      input slice_t [PLANS-1:0] row,
      input logic [PLAN_W-1:0] self,
      input logic [CH_W-1:0] first,
      input logic [CH_W-1:0] last,
      output logic shared,
      output logic found,
      output logic [PLAN_W-1:0] producer,
      output logic [WM_GROUP_W-1:0] group
  );
  // verilog_format: on
    shared = 1'b1;
    found = 1'b0;
    producer = '0;
    group = '0;
    for (int age = PLANS - 1; age >= 1; age--) begin
      logic [PLAN_W-1:0] index;
      index = self - PLAN_W'(age);
      if (row[index].on && last >= row[index].lo && first < row[index].hi) begin
        if (found) begin
          shared = 1'b0;
        end
        found = 1'b1;
        producer = index;
        group = WM_GROUP_W'(OFFSET_W'(first >> GROUP_SHIFT) + row[index].offset);
      end
    end
    if (found && (first >> GROUP_SHIFT) != (last >> GROUP_SHIFT)) begin
      shared = 1'b0;
    end
  endfunction

  always_comb begin
    find_producer(slices[cur[PLAN_W-1:0]], cur[PLAN_W-1:0], block_first, first_found, first_plan,
                  first_group);
    find_tile_producer(slices[cur[PLAN_W-1:0]], cur[PLAN_W-1:0], block_first, tile_last,
                       tile_shared, tile_found, tile_plan, tile_group);
    find_producer(slices[cur[PLAN_W-1:0]], cur[PLAN_W-1:0], chan_index + 1'b1, next_found,
                  next_plan, next_group);
  end

  // looked up one line ahead, so the issue cycle only reads the watermark
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      gate_on <= 1'b0;
      gate_plan <= '0;
      gate_layer <= '0;
      chain_group <= '0;
      chan_index <= '0;
    end else if (state == A_RUN && row_wise) begin
      gate_on <= tile_gate_on;
      gate_plan <= tile_gate_plan;
      gate_layer <= plans[tile_gate_plan].layer;
      chain_group <= tile_gate_group;
      chan_index <= block_first;
    end else if (state == A_RUN) begin
      gate_on <= first_found;
      gate_plan <= first_plan;
      gate_layer <= plans[first_plan].layer;
      chain_group <= first_group;
      chan_index <= block_first;
    end else if (load && !row_wise) begin
      gate_on <= next_found;
      gate_plan <= next_plan;
      gate_layer <= plans[next_plan].layer;
      chain_group <= next_group;
      chan_index <= chan_index + 1'b1;
    end
  end

  // a producer released since the lookup no longer gates, even if its slot is taken again
  assign gate_live = gate_on && alloc[gate_plan] && slices[cur[PLAN_W-1:0]][gate_plan].on
      && plans[gate_plan].layer == gate_layer;
  assign chain_ok = !gate_live
      || (wm_valid && wm_layer == gate_layer && (MAP_W + 1)'(wm_rows) >= run_need);

  assign run_last_chan = (chan == block_count - 1'b1);
  assign row_split = (row_chans > CH_W'(ROWS_MAX));
  assign run_last_row = (run_row == run_len - 1'b1) && !row_split;
  assign run_last = row_wise ? run_last_row : run_last_chan;
  assign req_lines = !row_wise ? ROWS_W'(run_len) : row_split ? ROWS_W'(PIECE_CHANS) :
      ROWS_W'(row_chans);

  // a row-wise tile of long rows marks every row ready as it arrives
  assign ms_due = row_marks ? !row_split : run_last;
  assign ms_rows = row_marks ? run_first + MAP_W'(run_row) + 1'b1 : run_first + MAP_W'(run_len);
  assign load = (state == A_REQ) && (!req_valid || req_ack) && chain_ok && !halt
      && (ms_ready || !ms_due);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= A_IDLE;
      cur <= flush ? next_layer : '0;
      req_valid <= 1'b0;
      wr_ptr <= '0;
      tile_later <= 1'b0;
      lines_issued <= '0;
      issued <= '0;
      layer_end <= 1'b0;

      // walk registers are cleared by reset only, a flush leaves them to be loaded again
      if (!rst_n) begin
        band_first <= '0;
        rep <= '0;
        rep_end <= '0;
        block_first <= '0;
        block_count <= '0;
        run_first <= '0;
        run_len <= '0;
        run_need <= '0;
        ramp_rows <= '0;
        ramp_pitch <= '0;
        ramp_words <= '0;
        chan <= '0;
        tile_last <= '0;
        row_wise <= 1'b0;
        row_marks <= 1'b0;
        tile_gate_on <= 1'b0;
        tile_gate_plan <= '0;
        tile_gate_group <= '0;
        run_row <= '0;
        row_chans <= '0;
      end
    end else begin
      layer_end <= 1'b0;
      if (req_ack) begin
        req_valid <= 1'b0;
      end

      case (state)
        A_IDLE: begin
          if (read_go[cur[PLAN_W-1:0]] && p.layer == cur && !halt) begin
            band_first <= '0;
            band_addr <= p.in_base;
            tile_later <= 1'b0;
            state <= A_BAND;
          end
        end

        A_BAND: begin
          rep <= '0;
          block_first <= '0;
          block_addr <= band_addr;
          rep_end <= is_dw ? CH_W'(CHUNK_DW) : p.in_channels;
          state <= A_BAND_WAIT;
        end

        A_BAND_WAIT: begin
          if (band_done) begin
            state <= A_TILE;
          end
        end

        A_TILE: begin
          if (p.in_channels - block_first < p.block_chans) begin
            block_count <= p.in_channels - block_first;
            tile_last   <= p.in_channels - 1'b1;
          end else begin
            block_count <= p.block_chans;
            tile_last   <= block_first + p.block_chans - 1'b1;
          end
          state <= A_ALLOC;
        end

        A_ALLOC: begin
          // a tile of one channel, or of channels from several producers or groups, goes by channel
          row_wise <= chan_rows && (block_count != CH_W'(1)) && tile_shared;
          row_marks <= chan_rows && (block_count != CH_W'(1)) && tile_shared
              && p.block_pitch >= ADDR_W'(RUN_BYTES_MAX);
          tile_gate_on <= tile_found;
          tile_gate_plan <= tile_plan;
          tile_gate_group <= tile_group;
          if (used + p.tile_words <= (ACT_AW + 1)'(ACT_WORDS)) begin
            run_dest <= wr_ptr[ACT_AW-1:0];
            wr_ptr <= wr_ptr + p.tile_words;
            run_first <= '0;
            run_addr <= block_addr;
            tile_later <= 1'b1;

            // only the layer's first tile ramps up, later tiles are read while compute is busy
            if (tile_later) begin
              ramp_rows  <= p.run_rows;
              ramp_pitch <= p.run_pitch;
              ramp_words <= p.run_words;
            end else begin
              ramp_rows  <= p.first_run;
              ramp_pitch <= p.first_run_pitch;
              ramp_words <= p.first_run_words;
            end
            state <= A_RUN;
          end
        end

        A_RUN: begin
          logic [MAP_W:0] len;
          logic [MAP_W:0] rows_end;
          len = (MAP_W + 1)'(ramp_rows);
          if ((MAP_W + 1)'(run_first) + len > (MAP_W + 1)'(tile_rows)) begin
            len = (MAP_W + 1)'(tile_rows - run_first);
          end
          rows_end = (MAP_W + 1)'(tile_first) + (((MAP_W + 1)'(run_first) + len) <<
              (is_1x1 && p.stride2));
          run_len <= RUN_W'(len);
          run_need <= (rows_end > (MAP_W + 1)'(p.in_height)) ? (MAP_W + 1)'(p.in_height) : rows_end;
          chan <= '0;
          chan_addr <= run_addr;
          chan_dest <= run_dest;
          run_row <= '0;
          row_chans <= block_count;
          row_addr <= run_addr;
          row_dest <= run_dest;
          if (ms_ready) begin
            state <= A_REQ;
          end
        end

        A_REQ: begin
          if (load) begin
            req_valid <= 1'b1;
            req.client <= CLIENT_ACT;
            req.layer <= p.layer;
            req.base <= chan_addr;
            req.row_bytes <= ROW_BYTES_W'(p.in_width);
            req.rows <= req_lines;
            req.dest <= STORE_AW'(chan_dest);
            lines_issued <= lines_issued + COUNT_W'(req_lines);
            issued <= issued + 1'b1;
            if (row_wise) begin
              req.pitch <= p.in_ch_pitch;
              req.store_step <= STORE_AW'(p.chan_stride);
            end else begin
              req.pitch <= p.line_pitch;
              req.store_step <= STORE_AW'(p.line_words);
            end

            // next channel, next piece of the row, or first channel of the next row
            if (!row_wise) begin
              chan <= chan + 1'b1;
              chan_addr <= chan_addr + p.in_ch_pitch;
              chan_dest <= chan_dest + p.chan_stride;
            end else if (row_split) begin
              row_chans <= row_chans - CH_W'(PIECE_CHANS);
              chan_addr <= chan_addr + (ADDR_W'(p.in_width) << PIECE_SHIFT);
              chan_dest <= chan_dest + (p.chan_stride << PIECE_SHIFT);
            end else begin
              run_row   <= run_row + 1'b1;
              row_chans <= block_count;
              row_addr  <= row_addr + p.line_pitch;
              row_dest  <= row_dest + ACT_AW'(p.line_words);
              chan_addr <= row_addr + p.line_pitch;
              chan_dest <= row_dest + ACT_AW'(p.line_words);
            end
            if (run_last) begin
              state <= A_NEXT_RUN;
            end
          end
        end

        A_NEXT_RUN: begin
          run_first <= run_first + MAP_W'(run_len);
          run_addr  <= run_addr + ramp_pitch;
          run_dest  <= run_dest + ramp_words;

          // runs double from the first one, so compute starts early and bursts grow long
          if ((RUN_W + 1)'(ramp_rows) << 1 < (RUN_W + 1)'(p.run_rows)) begin
            ramp_rows  <= ramp_rows << 1;
            ramp_pitch <= ramp_pitch << 1;
            ramp_words <= ramp_words << 1;
          end else begin
            ramp_rows  <= p.run_rows;
            ramp_pitch <= p.run_pitch;
            ramp_words <= p.run_words;
          end
          if (run_first + MAP_W'(run_len) >= tile_rows) begin
            state <= A_NEXT_TILE;
          end else begin
            state <= A_RUN;
          end
        end

        A_NEXT_TILE: begin
          if (block_first + p.block_chans < rep_end) begin
            block_first <= block_first + p.block_chans;
            block_addr <= block_addr + p.block_pitch;
            state <= A_TILE;
          end else if (block_mode && rep + 1'b1 < p.groups) begin
            rep <= rep + 1'b1;
            if (is_dw) begin
              block_first <= block_first + p.block_chans;
              block_addr <= block_addr + p.block_pitch;
              rep_end <= rep_end + CH_W'(CHUNK_DW);
            end else begin
              block_first <= '0;
              block_addr  <= band_addr;
            end
            state <= A_TILE;
          end else begin
            state <= A_NEXT_BAND;
          end
        end

        A_NEXT_BAND: begin
          if ((MAP_W + 1)'(band_first) + (MAP_W + 1)'(p.band_rows) < (MAP_W + 1)'(p.calc_height))
              begin
            band_first <= band_first + p.band_rows;
            band_addr <= band_addr + p.band_pitch - ((band_first == '0 && p.pad_top) ?
                p.line_pitch : '0);
            state <= A_BAND;
          end else begin
            state <= A_END;
          end
        end

        A_END: begin
          layer_end <= 1'b1;
          layer_end_plan <= cur[PLAN_W-1:0];
          cur <= cur + 1'b1;
          state <= A_IDLE;
        end

        default: state <= A_IDLE;
      endcase
    end
  end

  // milestone of a run, or of a row, pushed with its last request
  assign ms_push = load && ms_due;
  assign ms_in.lines = lines_issued + COUNT_W'(req_lines);
  assign ms_in.rows = ms_rows;
  assign ms_in.last = (ms_rows >= tile_rows);

  gw_fifo #(
      .WIDTH(MS_W),
      .DEPTH(MILESTONES)
  ) u_milestones (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(ms_push),
      .in_ready(ms_ready),
      .in_data(ms_in),
      .out_valid(ms_valid),
      .out_ready(ms_pop),
      .out_data(ms_out_bits),
      .count(ms_count)
  );

  assign ms_out = milestone_t'(ms_out_bits);
  assign ms_pop = ms_valid && count_ge(lines_arrived, ms_out.lines);

  // arrival and tile readiness
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      lines_arrived <= '0;
      tiles_ready <= '0;
      ready_rows <= '0;
      free_ptr <= '0;
    end else begin
      if (line_end) begin
        lines_arrived <= lines_arrived + 1'b1;
      end
      if (ms_pop) begin
        if (ms_out.last) begin
          tiles_ready <= tiles_ready + 1'b1;
          ready_rows  <= '0;
        end else begin
          ready_rows <= ms_out.rows;
        end
      end
      if (free_valid) begin
        free_ptr <= free_ptr + free_words;
      end
    end
  end

endmodule
