module gw_seq_compute
  import gw_pkg::*;
  import gw_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,

    // plans
    input plan_t [PLANS-1:0] plans,
    input logic [PLANS-1:0] planned,
    input logic [LAYER_W-1:0] next_layer,
    input logic [QUEUE_DEPTH-1:0] squash,

    // resources
    input logic [COUNT_W-1:0] tiles_ready,
    input logic [MAP_W-1:0] ready_rows,
    input logic [COUNT_W-1:0] blocks_good,
    input logic [COUNT_W-1:0] params_good,
    input logic obuf_free_valid,
    input logic [OBUF_LAW:0] obuf_free_words,
    input logic slot_room,

    // output slots for the write walker
    output logic slot_push,
    output logic [PLAN_W-1:0] slot_plan,
    output logic [GROUP_W-1:0] slot_group,
    output logic [MAP_W-1:0] slot_row_end,
    output logic [SLOT_ROWS_W-1:0] slot_rows,
    output logic [OBUF_LAW-1:0] slot_base,
    output logic [OUT_CH_W-1:0] slot_chans,
    output logic [OBUF_LAW:0] slot_words,
    output logic [ADDR_W-1:0] slot_group_addr,
    output logic [ADDR_W-1:0] slot_row_addr,
    output logic slot_layer_last,

    // segments
    output logic seg_valid,
    input  logic seg_ready,
    output seg_t seg,
    input  logic seg_done,

    // tiles released
    output logic act_free_valid,
    output logic [ACT_AW:0] act_free_words,

    output logic [SEG_COUNT_W-1:0] inflight
);

  typedef enum logic [3:0] {
    C_IDLE,
    C_LAYER,
    C_BAND,
    C_BAND_WAIT,
    C_GROUP,
    C_BLOCK,
    C_CHUNK,
    C_ROW,
    C_NEXT,
    C_NEXT_BLOCK,
    C_NEXT_BAND
  } state_e;

  typedef struct packed {
    logic tile_end;
    logic [ACT_AW:0] words;
  } side_t;

  localparam int SIDE_W = $bits(side_t);

  state_e state;
  logic [LAYER_W-1:0] cur;
  // each walker reads its own fields of the plan
  /* verilator lint_off UNUSEDSIGNAL */
  plan_t p;
  /* verilator lint_on UNUSEDSIGNAL */
  logic p_planned;
  logic is_1x1;
  logic is_dw;
  logic block_mode;
  logic [ACT_AW-1:0] chunk_stride;
  logic [ACT_AW-1:0] row_words;
  logic [CHUNK_CH_W-1:0] chunk_size;

  // loop state
  logic [MAP_W-1:0] band_first;
  logic [GROUP_W-1:0] group;
  logic [CH_W-1:0] block_first;
  logic [CH_W-1:0] block_count;
  logic [CH_W-1:0] rep_end;
  logic [CH_W-1:0] chunk_first;
  logic [MAP_W-1:0] row;
  logic signed [SIGNED_ROW_W-1:0] y;
  logic [MAP_W:0] need;
  logic [MAP_W:0] first_need;
  logic [PIX_W-1:0] pixel;
  logic [ACT_AW-1:0] row_addr;
  logic [ACT_AW-1:0] chunk_addr;
  logic [ACT_AW-1:0] tile_base;
  logic [COUNT_W-1:0] tile_seq;
  logic [COUNT_W-1:0] block_seq;
  logic [COUNT_W-1:0] visit;
  logic [CHUNK_CH_W-1:0] chan_count;
  logic first_pass;
  logic last_pass;
  logic chunk_block_last;
  logic tile_end_chunk;
  logic band_last;
  logic group_last;

  // band geometry
  logic band_start;
  logic band_done;
  logic [MAP_W-1:0] band_rows;
  logic [MAP_W-1:0] tile_first;
  logic [MAP_W-1:0] tile_rows;
  logic signed [SIGNED_ROW_W-1:0] band_top;

  // output slots
  logic [SLOT_ROWS_W:0] slot_left;
  logic [OBUF_LAW-1:0] out_addr;
  logic [OBUF_LAW:0] obuf_used;
  logic [OBUF_LAW-1:0] obuf_ptr;
  logic [ADDR_W-1:0] group_addr;
  logic [ADDR_W-1:0] band_row_addr;
  logic [ADDR_W-1:0] row_addr_out;
  logic [SLOT_ROWS_W-1:0] ramp_shift;
  logic ramp_full;
  logic [SLOT_ROWS_W-1:0] cur_slot_rows;
  logic [OBUF_LAW:0] cur_slot_words;
  logic [ADDR_W-1:0] cur_slot_pitch;
  logic [ADDR_W-1:0] open_slot_pitch;

  // issue
  logic halt;
  logic row_last;
  logic slot_start;
  logic ready_ok;
  logic weights_ok;
  logic params_ok;
  logic space_ok;
  logic room_ok;
  logic load;
  logic [MAP_W-1:0] out_rows_left;
  logic [SLOT_ROWS_W-1:0] rows_in_slot;
  logic pool_odd;

  // segments in flight
  logic handshake;
  side_t side_q;
  side_t side_out;
  logic [SIDE_W-1:0] side_bits;
  logic side_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic side_ready;  // room is checked against the count before a segment loads
  /* verilator lint_on UNUSEDSIGNAL */

  // the plan of the current layer is registered to keep the four-way select out of every
  // walker decision, so a layer starts one cycle after its plan is published
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p <= '0;
    end else begin
      p <= plans[cur[PLAN_W-1:0]];
    end
  end

  // the walker leaves idle on a planned flag sampled with the plan, so the layer compare
  // never sees a plan slot that has not been published
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      p_planned <= 1'b0;
    end else begin
      p_planned <= planned[cur[PLAN_W-1:0]];
    end
  end

  assign is_1x1 = (p.kernel == KERNEL_1X1);
  assign is_dw = (p.kernel == KERNEL_DW3X3);
  assign block_mode = is_dw || (p.block_chans != p.in_channels);
  assign halt = squash[cur];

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

  assign band_start = (state == C_BAND);

  // tile rows that the first output row of the band reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_need <= '0;
    end else if (band_done) begin
      first_need <= (MAP_W + 1)'(band_top + SIGNED_ROW_W'(3) - SIGNED_ROW_W'(tile_first));
    end
  end

  // issue conditions of the segment at the walker
  assign row_last = (row == band_rows - 1'b1);
  assign slot_start = last_pass && (slot_left == '0);
  assign pool_odd = p.pool && row[0];
  assign out_rows_left = p.pool ? ((band_rows - row) >> 1) : (band_rows - row);
  assign rows_in_slot = (out_rows_left < MAP_W'(cur_slot_rows)) ? SLOT_ROWS_W'(out_rows_left) :
      cur_slot_rows;

  // slots of a new layer start at one row and double, so its first rows fit beside the
  // previous layer's slots that are still draining
  assign cur_slot_rows = ramp_full ? p.slot_rows : SLOT_ROWS_W'(1) << ramp_shift;
  assign cur_slot_words = ramp_full ? p.slot_words : (OBUF_LAW + 1)'(p.out_words) << ramp_shift;
  assign cur_slot_pitch = ramp_full ? p.slot_pitch : p.out_row_pitch << ramp_shift;

  assign ready_ok = (tiles_ready != tile_seq && count_ge(
      tiles_ready, tile_seq
  )) || ((MAP_W + 1)'(ready_rows) >= need);
  assign weights_ok = count_ge(blocks_good, block_seq + 1'b1);
  assign params_ok = !last_pass || count_ge(params_good, visit + 1'b1);
  assign space_ok = !slot_start || (slot_room &&
      obuf_used + cur_slot_words <= (OBUF_LAW + 1)'(OBUF_BANK_WORDS));
  assign room_ok = (32'(inflight) + 32'(seg_valid) < SEG_INFLIGHT);
  assign load = (state == C_ROW) && (!seg_valid || seg_ready) && !halt && ready_ok
      && weights_ok && params_ok && space_ok && room_ok;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= C_IDLE;
      cur <= flush ? next_layer : '0;
      seg_valid <= 1'b0;
      tile_seq <= '0;
      tile_base <= '0;
      block_seq <= '0;
      visit <= '0;
      obuf_ptr <= '0;
      slot_push <= 1'b0;
      ramp_shift <= '0;
      ramp_full <= 1'b0;
      row <= '0;
      // synthesis maps the zero load of C_LAYER as x & ~x on some bits of the old value, so
      // the register is reset to be known in a netlist started from X
      band_row_addr <= '0;

      // walk registers are cleared by reset only, a flush leaves them to be loaded again
      if (!rst_n) begin
        band_last <= 1'b0;
        group <= '0;
        group_last <= 1'b0;
        chunk_first <= '0;
        chunk_block_last <= 1'b0;
        tile_end_chunk <= 1'b0;
        first_pass <= 1'b0;
        last_pass <= 1'b0;
        y <= '0;
        need <= '0;
        slot_left <= '0;
        out_addr <= '0;
        row_addr_out <= '0;
      end
    end else begin
      slot_push <= 1'b0;
      if (seg_ready) begin
        seg_valid <= 1'b0;
      end

      case (state)
        C_IDLE: begin
          if (p_planned && p.layer == cur && !halt) begin
            state <= C_LAYER;
          end
        end

        C_LAYER: begin
          chunk_size <= chunk_chans(p.kernel);
          chunk_stride <= is_1x1 ? ((p.chan_stride << 5) + (p.chan_stride << 2)) :
              (p.chan_stride << 2);
          row_words <= is_1x1 ? ACT_AW'(p.line_words) : (ACT_AW'(p.line_words) << p.stride2);
          band_first <= '0;
          group_addr <= p.out_base;
          band_row_addr <= '0;
          ramp_shift <= '0;
          ramp_full <= (p.slot_rows <= SLOT_ROWS_W'(1));
          state <= C_BAND;
        end

        C_BAND: begin
          group <= '0;
          block_first <= '0;
          rep_end <= is_dw ? CH_W'(CHUNK_DW) : p.in_channels;
          group_addr <= p.out_base;
          state <= C_BAND_WAIT;
        end

        C_BAND_WAIT: begin
          if (band_done) begin
            band_last <= (MAP_W + 1)'(band_first) + (MAP_W + 1)'(band_rows) >=
                (MAP_W + 1)'(p.calc_height);
            state <= C_GROUP;
          end
        end

        C_GROUP: begin
          group_last <= (group + 1'b1 == p.groups);
          state <= C_BLOCK;
        end

        C_BLOCK: begin
          block_count <= (p.in_channels - block_first < p.block_chans) ?
              p.in_channels - block_first : p.block_chans;
          chunk_first <= block_first;
          chunk_addr <= tile_base;
          state <= C_CHUNK;
        end

        C_CHUNK: begin
          logic [CH_W-1:0] rest;
          rest = block_first + block_count - chunk_first;
          chan_count <= (rest < CH_W'(chunk_size)) ? CHUNK_CH_W'(rest) : chunk_size;
          chunk_block_last <= (rest <= CH_W'(chunk_size));
          tile_end_chunk <= (rest <= CH_W'(chunk_size))
              && (block_mode || (group_last && block_first + p.block_chans >= rep_end));
          first_pass <= is_dw || (chunk_first == '0);
          last_pass <= is_dw || (chunk_first + CH_W'(chunk_size) >= p.in_channels);
          row <= '0;
          y <= band_top;
          need <= is_1x1 ? (MAP_W + 1)'(1) : (first_need > (MAP_W + 1)'(tile_rows)) ?
              (MAP_W + 1)'(tile_rows) : first_need;
          row_addr <= band_top[SIGNED_ROW_W-1] ? chunk_addr - ACT_AW'(p.line_words) : chunk_addr;
          pixel <= '0;
          slot_left <= '0;
          row_addr_out <= band_row_addr;
          state <= C_ROW;
        end

        C_ROW: begin
          if (load) begin
            logic [MAP_W:0] need_next;
            seg_valid <= 1'b1;
            row <= row + 1'b1;
            y <= y + (SIGNED_ROW_W'(1) << (p.stride2 && !is_1x1));
            need_next = need + (MAP_W + 1)'(is_1x1 ? 1 : (1 << p.stride2));
            need <= (need_next > (MAP_W + 1)'(tile_rows)) ? (MAP_W + 1)'(tile_rows) : need_next;
            row_addr <= row_addr + row_words;
            pixel <= pixel + PIX_W'(p.calc_width);

            // output slot of the last pass
            if (last_pass) begin
              if (slot_start) begin
                slot_push <= 1'b1;
                slot_plan <= cur[PLAN_W-1:0];
                slot_group <= group;
                slot_row_end <= (p.pool ? (band_first + row) >> 1 : band_first + row)
                    + MAP_W'(rows_in_slot);
                slot_rows <= rows_in_slot;
                slot_base <= obuf_ptr;
                slot_chans <= is_dw ? OUT_CH_W'(block_count) : OUT_CH_W'(LANES);
                slot_words <= cur_slot_words;
                slot_group_addr <= group_addr;
                slot_row_addr <= row_addr_out;
                slot_layer_last <= band_last && group_last
                    && (MAP_W + 1)'(out_rows_left) <= (MAP_W + 1)'(rows_in_slot);
                obuf_ptr <= obuf_ptr + OBUF_LAW'(cur_slot_words);
                open_slot_pitch <= cur_slot_pitch;
                if (!ramp_full) begin
                  if ((SLOT_ROWS_W + 1)'(2) << ramp_shift >= (SLOT_ROWS_W + 1)'(p.slot_rows)) begin
                    ramp_full <= 1'b1;
                  end else begin
                    ramp_shift <= ramp_shift + 1'b1;
                  end
                end
                out_addr  <= obuf_ptr;
                slot_left <= ((SLOT_ROWS_W + 1)'(rows_in_slot) << p.pool) - 1'b1;
              end else begin
                slot_left <= slot_left - 1'b1;
              end
              if (slot_start && rows_in_slot == 1 && !p.pool) begin
                row_addr_out <= row_addr_out + cur_slot_pitch;
              end else if (slot_left == (SLOT_ROWS_W + 1)'(1)) begin
                row_addr_out <= row_addr_out + open_slot_pitch;
              end
            end

            seg.kernel <= p.kernel;
            seg.stride2 <= p.stride2;
            seg.row_addr[0] <= row_addr;
            seg.row_addr[1] <= row_addr + ACT_AW'(p.line_words);
            seg.row_addr[2] <= row_addr + (ACT_AW'(p.line_words) << 1);
            for (int k = 0; k < 3; k++) begin
              seg.row_pad[k] <= !is_1x1 && (y + SIGNED_ROW_W'(k) < 0 ||
                  y + SIGNED_ROW_W'(k) >= SIGNED_ROW_W'(p.in_height));
            end
            seg.chan_stride <= p.chan_stride;
            seg.chan_count <= chan_count;
            seg.in_width <= p.in_width;
            seg.pad_left <= p.pad_left;
            seg.out_width <= p.calc_width;
            seg.tag.layer <= p.layer;
            seg.tag.dw <= is_dw;
            seg.tag.zx <= p.zx;
            seg.tag.wset <= block_seq[0];
            seg.tag.chunk_first <= (row == '0);
            seg.tag.first_pass <= first_pass;
            seg.tag.last_pass <= last_pass;
            seg.tag.pixel <= pixel;
            seg.tag.pslot <= visit[PSLOT_W-1:0];
            seg.tag.pslot_end <= last_pass && row_last;
            seg.tag.out_addr <= slot_start ? obuf_ptr : out_addr;
            seg.tag.out_col <= '0;
            seg.tag.out_chans <= is_dw ? OUT_CH_W'(block_count) : OUT_CH_W'(LANES);
            seg.tag.pool <= p.pool;
            seg.tag.pool_row_odd <= pool_odd;
            seg.tag.row_end <= 1'b0;
            seg.tag.slot_end <= last_pass && (slot_start ? (rows_in_slot == 1 && !p.pool) :
                slot_left == (SLOT_ROWS_W + 1)'(1));
            side_q.tile_end <= tile_end_chunk && row_last;
            side_q.words <= p.tile_words;

            // next output row of the slot
            if (last_pass && (!p.pool || pool_odd)) begin
              out_addr <= (slot_start ? obuf_ptr : out_addr) + OBUF_LAW'(p.out_words);
            end

            if (row_last) begin
              state <= C_NEXT;
            end
          end
        end

        C_NEXT: begin
          block_seq <= block_seq + 1'b1;
          if (!chunk_block_last) begin
            chunk_first <= chunk_first + CH_W'(chunk_size);
            chunk_addr <= chunk_addr + chunk_stride;
            state <= C_CHUNK;
          end else begin
            if (block_mode) begin
              tile_seq  <= tile_seq + 1'b1;
              tile_base <= tile_base + ACT_AW'(p.tile_words);
            end
            state <= C_NEXT_BLOCK;
          end
        end

        C_NEXT_BLOCK: begin
          if (block_first + p.block_chans < rep_end) begin
            block_first <= block_first + p.block_chans;
            state <= C_BLOCK;
          end else begin
            visit <= visit + 1'b1;
            if (!group_last) begin
              group <= group + 1'b1;
              group_addr <= group_addr + (p.out_ch_pitch << GROUP_SHIFT);
              if (is_dw) begin
                block_first <= block_first + p.block_chans;
                rep_end <= rep_end + CH_W'(CHUNK_DW);
              end else begin
                block_first <= '0;
              end
              state <= C_GROUP;
            end else begin
              if (!block_mode) begin
                tile_seq  <= tile_seq + 1'b1;
                tile_base <= tile_base + ACT_AW'(p.tile_words);
              end
              state <= C_NEXT_BAND;
            end
          end
        end

        C_NEXT_BAND: begin
          if (!band_last) begin
            band_first <= band_first + p.band_rows;
            band_row_addr <= band_row_addr + p.band_out_pitch;
            state <= C_BAND;
          end else begin
            cur   <= cur + 1'b1;
            state <= C_IDLE;
          end
        end

        default: state <= C_IDLE;
      endcase
    end
  end

  // output buffer words reserved
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      obuf_used <= '0;
    end else begin
      obuf_used <= obuf_used + ((load && slot_start) ? cur_slot_words : '0)
          - (obuf_free_valid ? obuf_free_words : '0);
    end
  end

  // segments handed over and not yet done
  assign handshake = seg_valid && seg_ready;

  gw_fifo #(
      .WIDTH(SIDE_W),
      .DEPTH(SEG_INFLIGHT)
  ) u_inflight (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .in_valid(handshake),
      .in_ready(side_ready),
      .in_data(side_q),
      .out_valid(side_valid),
      .out_ready(seg_done),
      .out_data(side_bits),
      .count(inflight)
  );

  assign side_out = side_t'(side_bits);

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      act_free_valid <= 1'b0;
      act_free_words <= '0;
    end else begin
      act_free_valid <= seg_done && side_valid && side_out.tile_end;
      act_free_words <= side_out.words;
    end
  end

endmodule
