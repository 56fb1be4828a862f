module gw_nlu_seq_walk
  import gw_pkg::*;
  import gw_nlu_pkg::*;
  import gw_nlu_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [LAYER_W-1:0] next_layer,
    input logic [QUEUE_DEPTH-1:0] squash,

    // held descriptors
    input logic [NLU_PLANS-1:0] alloc,
    input logic [NLU_PLANS-1:0] read_go,
    input logic [NLU_PLANS-1:0] filled,
    input nlu_desc_t [NLU_PLANS-1:0] descs,

    // output slots
    input logic slot_free,
    input logic [OSLOT_W-1:0] slot_next,
    output logic slot_take,

    // commands
    input  logic   issue_ready,
    output logic   issue_fire,
    output issue_t issue,

    // end of a walk
    output logic walk_done,
    output logic [NLU_PLAN_W-1:0] walk_done_plan,
    output logic busy
);

  typedef enum logic [3:0] {
    W_IDLE,
    W_SHAPE,
    W_MODE,
    W_FIT,
    W_BAND,
    W_GROUP,
    W_SLOTS,
    W_PASS,
    W_SIZE,
    W_STRIDE,
    W_RUN
  } state_e;

  state_e state;
  logic [LAYER_W-1:0] walk_layer;
  logic [NLU_PLAN_W-1:0] plan;
  // the walk reads only the fields that shape it
  /* verilator lint_off UNUSEDSIGNAL */
  nlu_desc_t d;
  /* verilator lint_on UNUSEDSIGNAL */

  // descriptor shape
  logic [MAP_W-1:0] padded_width;
  logic [2*MAP_W-1:0] plane_bytes;
  logic [MAP_W+CH_W-1:0] pixel_row_bytes;
  logic [RUN_W-1:0] tensor_bytes;
  logic per_lane;
  logic per_row;
  logic classifier;
  logic rows_run;
  logic dense_planar;
  logic dense_interleaved;
  walk_mode_e mode;
  logic inner_rows;
  logic [SLOT_W:0] band;
  logic [SLOT_W:0] group_size;
  logic [SLOT_W:0] fit_max;
  logic [$clog2(SLOT_W+1)-1:0] fit_bit;
  logic [SLOT_W:0] fit_try;
  logic [RUN_W-1:0] fit_unit;
  logic [RUN_W+SLOT_W:0] fit_bytes;
  logic [RUN_W+SLOT_W:0] fit_bytes_try;
  logic fit_fits;
  logic fit_skip;
  logic fit_command;
  logic [WPR_W-1:0] command_rows;
  logic [ADDR_W-1:0] group_in_step;
  logic [ADDR_W-1:0] group_out_step;
  logic [SLOT_W:0] row_slot_step;
  logic [SLOT_W:0] chan_slot_step;

  // groups
  logic [MAP_W:0] rows_left;
  logic [COUNT_W-1:0] chans_left;
  logic [ADDR_W-1:0] next_in;
  logic [ADDR_W-1:0] next_out;
  logic sset_next;
  group_t cur;
  group_t prev;
  group_t group;
  logic cur_valid;
  logic prev_valid;
  logic cur_more;
  logic [MAP_W:0] group_rows;
  logic [COUNT_W-1:0] group_chans;

  // pass
  nlu_pass_e pass;
  logic use_prev;
  logic wide_out;
  logic [RUN_W-1:0] run_bytes;
  logic [COUNT_W-1:0] inner_count;
  logic [COUNT_W-1:0] outer_count;
  logic [ADDR_W-1:0] inner_in_pitch;
  logic [ADDR_W-1:0] inner_out_pitch;
  logic [ADDR_W-1:0] outer_in_pitch;
  logic [ADDR_W-1:0] outer_out_pitch;
  logic [SLOT_W:0] inner_slot_step;
  logic [SLOT_W:0] outer_slot_step;
  logic [ADDR_W-1:0] base_in;
  logic [ADDR_W-1:0] base_out;
  logic piece;
  logic [PIECE_W-1:0] piece_bytes;
  logic [WPR_W-1:0] rows_cmd;
  logic [ADDR_W-1:0] step_in;
  logic [ADDR_W-1:0] step_out;
  logic [SLOT_W:0] step_slot;
  logic [RUN_W:0] out_run_bytes;
  logic [WPR_W-1:0] out_run_words;

  // cursor
  logic [ADDR_W-1:0] cur_in;
  logic [ADDR_W-1:0] cur_out;
  logic [ADDR_W-1:0] row_in;
  logic [ADDR_W-1:0] row_out;
  logic [ADDR_W-1:0] outer_in;
  logic [ADDR_W-1:0] outer_out;
  logic [SLOT_W:0] row_slot;
  logic [SLOT_W:0] outer_slot;
  logic [COUNT_W-1:0] inner_left;
  logic [COUNT_W-1:0] outer_left;
  logic [RUN_W-1:0] run_left;
  logic first;

  // command of this cycle
  logic [ROWS_W-1:0] cmd_rows;
  logic [ROW_BYTES_W-1:0] cmd_bytes;
  logic piece_end;
  logic inner_end;
  logic outer_end;
  logic pass_end;
  logic needs_slot;
  logic start;

  assign plan = walk_layer[NLU_PLAN_W-1:0];
  assign busy = (state != W_IDLE);
  assign start = (state == W_IDLE) && alloc[plan] && descs[plan].layer == walk_layer
      && filled[plan] && read_go[plan] && !squash[walk_layer];

  // descriptor shape
  always_ff @(posedge clk) begin
    if (state == W_IDLE && start) begin
      d <= descs[plan];
    end

    if (state == W_SHAPE) begin
      padded_width <= (d.width + MAP_W'(NLU_LANES - 1)) & ~MAP_W'(NLU_LANES - 1);
      plane_bytes <= d.width * d.height;
      pixel_row_bytes <= d.width * d.channels;
      classifier <= d.func == FUNC_SOFTMAX_C && d.width == MAP_W'(1) && d.height == MAP_W'(1)
          && d.in_ch_pitch == ADDR_W'(1) && d.out_ch_pitch == (d.out16 ? ADDR_W'(2) : ADDR_W'(1));
      rows_run <= d.height == MAP_W'(1) || (d.in_row_pitch == ADDR_W'(d.width)
          && d.out_row_pitch == ADDR_W'(d.width) << d.out16);
    end

    if (state == W_MODE) begin
      tensor_bytes <= RUN_W'(plane_bytes) * RUN_W'(d.channels);
      per_lane <= d.func == FUNC_SOFTMAX_C && !classifier;
      per_row <= d.func == FUNC_SOFTMAX_S || classifier;
      dense_planar <= rows_run && (d.channels == CH_W'(1)
          || (d.in_ch_pitch == ADDR_W'(plane_bytes)
          && d.out_ch_pitch == ADDR_W'(plane_bytes) << d.out16));
      dense_interleaved <= (d.channels == CH_W'(1)
          || (d.in_ch_pitch == ADDR_W'(d.width) && d.out_ch_pitch == ADDR_W'(d.width) << d.out16))
          && (d.height == MAP_W'(1) || (d.in_row_pitch == ADDR_W'(pixel_row_bytes)
          && d.out_row_pitch == ADDR_W'(pixel_row_bytes) << d.out16));
      band <= (SLOT_W + 1)'(band_rows((MAP_W - LANE_IDX_W + 1)'(padded_width[MAP_W-1:LANE_IDX_W])));
      fit_skip <= !d.out16 || (d.func == FUNC_SOFTMAX_C && !classifier && rows_run);
      fit_command <= d.func == FUNC_SOFTMAX_S && !rows_run && d.channels != CH_W'(1)
          && (d.height == MAP_W'(1) || d.in_row_pitch > d.in_ch_pitch);
      command_rows <= rows_per_slot(WPR_W'(padded_width[MAP_W-1:LANE_IDX_W]));
    end

    if (state == W_BAND) begin
      if (classifier || (d.func[1] == 1'b0 && (dense_planar || dense_interleaved))) begin
        mode <= WALK_RUN;
      end else if (rows_run) begin
        mode <= WALK_PLANE;
      end else begin
        mode <= WALK_ROWS;
      end
      if (per_lane) begin
        group_in_step <= ADDR_W'(group_size) * d.in_row_pitch;
        group_out_step <= ADDR_W'(group_size) * d.out_row_pitch;
        inner_rows <= d.channels == CH_W'(1) || (group_size != (SLOT_W + 1)'(1)
            && d.height != MAP_W'(1)
            && d.in_row_pitch <= d.in_ch_pitch);
      end else begin
        group_in_step <= ADDR_W'(group_size) * d.in_ch_pitch;
        group_out_step <= ADDR_W'(group_size) * d.out_ch_pitch;
        inner_rows <= d.channels == CH_W'(1) || (d.height != MAP_W'(1)
            && d.in_row_pitch <= d.in_ch_pitch);
      end
      row_slot_step  <= per_lane ? (SLOT_W + 1)'(padded_width) : '0;
      chan_slot_step <= (SLOT_W + 1)'(per_row);
    end
  end

  // group geometry
  always_comb begin
    if (per_lane) begin
      group_rows  = ((MAP_W + 1)'(group_size) < rows_left) ? (MAP_W + 1)'(group_size) : rows_left;
      group_chans = COUNT_W'(d.channels);
    end else if (per_row && !classifier) begin
      group_rows  = (MAP_W + 1)'(d.height);
      group_chans = (chans_left > COUNT_W'(group_size)) ? COUNT_W'(group_size) : chans_left;
    end else begin
      group_rows  = (MAP_W + 1)'(d.height);
      group_chans = COUNT_W'(d.channels);
    end
  end

  assign group = use_prev ? prev : cur;

  // largest group under the byte limit, one bit a cycle
  assign fit_max = per_lane ? (SLOT_W + 1)'(band) : (SLOT_W + 1)'(GROUP_CHANS);
  assign fit_unit = per_lane ? RUN_W'(pixel_row_bytes) : RUN_W'(plane_bytes);
  assign fit_try = group_size | ((SLOT_W + 1)'(1) << fit_bit);
  assign fit_bytes_try = fit_bytes + ((RUN_W + SLOT_W + 1)'(fit_unit) << fit_bit);
  assign fit_fits = fit_try <= fit_max && fit_bytes_try <= (RUN_W + SLOT_W + 1)'(GROUP_BYTES_WIDE);

  // pass geometry
  assign out_run_bytes = (RUN_W + 1)'(run_bytes) << wide_out;
  // only read when the run fits one slot, so the low bits hold the whole count
  assign out_run_words = WPR_W'(out_run_bytes[RUN_W:5]) + WPR_W'(out_run_bytes[4:0] != '0);

  // command of this cycle
  assign needs_slot = (pass == PASS_ELEM) || (pass == PASS_OUT);
  assign piece_end = !piece || run_left <= RUN_W'(piece_bytes);
  assign inner_end = piece_end && (piece ? inner_left == COUNT_W'(1)
      : inner_left <= COUNT_W'(rows_cmd));
  assign outer_end = outer_left == COUNT_W'(1);
  assign pass_end = inner_end && outer_end;
  assign cmd_rows = piece ? ROWS_W'(1)
      : (inner_left > COUNT_W'(rows_cmd)) ? ROWS_W'(rows_cmd) : ROWS_W'(inner_left);
  assign cmd_bytes = !piece ? ROW_BYTES_W'(run_bytes)
      : (run_left > RUN_W'(piece_bytes)) ? ROW_BYTES_W'(piece_bytes) : ROW_BYTES_W'(run_left);
  assign issue_fire = (state == W_RUN) && issue_ready && !squash[walk_layer]
      && (!needs_slot || slot_free);
  assign slot_take = issue_fire && needs_slot;

  always_comb begin
    issue = '0;
    issue.plan = plan;
    issue.has_write = needs_slot;

    issue.rd.client = CLIENT_ACT;
    issue.rd.layer = walk_layer;
    issue.rd.base = cur_in;
    issue.rd.row_bytes = cmd_bytes;
    issue.rd.rows = cmd_rows;
    issue.rd.pitch = inner_in_pitch;
    issue.rd.dest = '0;

    issue.cmd.layer = walk_layer;
    issue.cmd.pass = pass;
    issue.cmd.tset = walk_layer[0];
    issue.cmd.sset = group.sset;
    issue.cmd.per_lane = per_lane;
    issue.cmd.group_first = first;
    issue.cmd.group_last = pass_end;
    issue.cmd.slot_base = row_slot[SLOT_W-1:0];
    issue.cmd.slot_step = inner_slot_step;
    issue.cmd.group_slots = group.slots;
    issue.cmd.rows = cmd_rows;
    issue.cmd.row_bytes = cmd_bytes;
    issue.cmd.oslot = slot_next;
    issue.cmd.out16 = d.out16;
    issue.cmd.q = d.q;
    issue.cmd.zy = d.zy;

    issue.wr.layer = walk_layer;
    issue.wr.base = cur_out;
    issue.wr.row_bytes = cmd_bytes << d.out16;
    issue.wr.rows = cmd_rows;
    issue.wr.pitch = inner_out_pitch;
    issue.wr.src = '0;
  end

  // walk
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= W_IDLE;
      walk_layer <= !rst_n ? '0 : next_layer;
      walk_done <= 1'b0;
      walk_done_plan <= '0;
      sset_next <= 1'b0;
      pass <= PASS_ELEM;
      use_prev <= 1'b0;
      cur_valid <= 1'b0;
      prev_valid <= 1'b0;
      cur_more <= 1'b0;
      first <= 1'b0;
    end else begin
      walk_done <= 1'b0;
      case (state)
        W_IDLE: begin
          if (start) begin
            state <= W_SHAPE;
          end
        end

        W_SHAPE: state <= W_MODE;

        W_MODE: begin
          fit_bit <= $clog2(SLOT_W + 1)'(SLOT_W);
          fit_bytes <= '0;
          group_size <= '0;
          state <= W_FIT;
        end

        // At 16-bit output an OUT pass writes twice what it reads, and the output slots can
        // hold only so much of it. Groups are cut so that one OUT pass fits the slots, which
        // lets its writes run under the next group's reads. Planar bands are left whole,
        // because there the band sets the length of each read and shorter reads cost more than
        // the writes. Channel groups of a row-interleaved tensor also set the read length, so
        // they take the channels of one full OUT command instead, which keeps the reads and
        // the slots full and still gives the writes a next group to run under.
        W_FIT: begin
          if (fit_skip) begin
            group_size <= fit_max;
            state <= W_BAND;
          end else if (fit_command) begin
            group_size <= (SLOT_W + 1)'(command_rows);
            state <= W_BAND;
          end else begin
            if (fit_fits) begin
              group_size <= fit_try;
              fit_bytes  <= fit_bytes_try;
            end
            fit_bit <= fit_bit - 1'b1;
            if (fit_bit == '0) begin
              state <= W_BAND;
              if (!fit_fits && group_size == '0) begin
                group_size <= (SLOT_W + 1)'(1);
              end
            end
          end
        end

        W_BAND: begin
          rows_left <= (MAP_W + 1)'(d.height);
          chans_left <= COUNT_W'(d.channels);
          next_in <= '0;
          next_out <= '0;
          cur_valid <= 1'b0;
          prev_valid <= 1'b0;
          use_prev <= 1'b0;
          pass <= d.func[1] ? PASS_MAX : PASS_ELEM;
          state <= W_GROUP;
        end

        W_GROUP: begin
          cur.in_offset <= next_in;
          cur.out_offset <= next_out;
          cur.rows <= group_rows;
          cur.chans <= group_chans;
          cur.sset <= sset_next;
          cur_valid <= 1'b1;
          sset_next <= !sset_next;
          next_in <= next_in + group_in_step;
          next_out <= next_out + group_out_step;
          if (per_lane) begin
            rows_left <= rows_left - group_rows;
            cur_more  <= rows_left != group_rows;
          end else if (per_row && !classifier) begin
            chans_left <= chans_left - group_chans;
            cur_more   <= chans_left != group_chans;
          end else begin
            cur_more <= 1'b0;
          end
          state <= W_SLOTS;
        end

        W_SLOTS: begin
          if (per_lane) begin
            cur.slots <= (SLOT_W + 1)'((cur.rows - 1'b1) * ((mode == WALK_PLANE) ?
                (MAP_W + 1)'(d.width) : (MAP_W + 1)'(padded_width))) + (SLOT_W + 1)'(d.width);
          end else if (classifier) begin
            cur.slots <= (SLOT_W + 1)'(1);
          end else begin
            cur.slots <= (SLOT_W + 1)'(cur.chans);
          end
          state <= W_PASS;
        end

        W_PASS: begin
          wide_out <= d.out16 && ((pass == PASS_ELEM) || (pass == PASS_OUT));
          base_in <= d.in_base + group.in_offset;
          base_out <= d.out_base + group.out_offset;
          outer_in_pitch <= '0;
          outer_out_pitch <= '0;
          outer_slot_step <= '0;
          outer_count <= COUNT_W'(1);
          case (mode)
            WALK_RUN: begin
              run_bytes <= tensor_bytes;
              inner_count <= COUNT_W'(1);
              inner_in_pitch <= ADDR_W'(tensor_bytes);
              inner_out_pitch <= ADDR_W'(tensor_bytes) << d.out16;
              inner_slot_step <= '0;
            end
            WALK_PLANE: begin
              run_bytes <= RUN_W'(group.rows) * RUN_W'(d.width);
              inner_count <= group.chans;
              inner_in_pitch <= d.in_ch_pitch;
              inner_out_pitch <= d.out_ch_pitch;
              inner_slot_step <= chan_slot_step;
            end
            default: begin
              run_bytes <= RUN_W'(d.width);
              if (inner_rows) begin
                inner_count <= COUNT_W'(group.rows);
                inner_in_pitch <= d.in_row_pitch;
                inner_out_pitch <= d.out_row_pitch;
                inner_slot_step <= row_slot_step;
                outer_count <= group.chans;
                outer_in_pitch <= d.in_ch_pitch;
                outer_out_pitch <= d.out_ch_pitch;
                outer_slot_step <= chan_slot_step;
              end else begin
                inner_count <= group.chans;
                inner_in_pitch <= d.in_ch_pitch;
                inner_out_pitch <= d.out_ch_pitch;
                inner_slot_step <= chan_slot_step;
                outer_count <= COUNT_W'(group.rows);
                outer_in_pitch <= d.in_row_pitch;
                outer_out_pitch <= d.out_row_pitch;
                outer_slot_step <= row_slot_step;
              end
            end
          endcase
          state <= W_SIZE;
        end

        W_SIZE: begin
          piece <= out_run_bytes > (RUN_W + 1)'(PIECE_BYTES);
          piece_bytes <= wide_out ? PIECE_W'(PIECE_BYTES / 2) : PIECE_W'(PIECE_BYTES);
          rows_cmd <= (out_run_bytes > (RUN_W + 1)'(PIECE_BYTES)) ? WPR_W'(1) : rows_per_slot(
              out_run_words
          );
          state <= W_STRIDE;
        end

        W_STRIDE: begin
          step_in <= ADDR_W'(rows_cmd) * inner_in_pitch;
          step_out <= ADDR_W'(rows_cmd) * inner_out_pitch;
          step_slot <= (SLOT_W + 1)'(rows_cmd) * inner_slot_step;
          cur_in <= base_in;
          cur_out <= base_out;
          row_in <= base_in;
          row_out <= base_out;
          outer_in <= base_in;
          outer_out <= base_out;
          row_slot <= '0;
          outer_slot <= '0;
          inner_left <= inner_count;
          outer_left <= outer_count;
          run_left <= run_bytes;
          first <= 1'b1;
          state <= W_RUN;
        end

        W_RUN: begin
          if (issue_fire) begin
            first <= 1'b0;
            if (!piece_end) begin
              cur_in   <= cur_in + ADDR_W'(piece_bytes);
              cur_out  <= cur_out + ADDR_W'(PIECE_BYTES);
              run_left <= run_left - RUN_W'(piece_bytes);
            end else if (!inner_end) begin
              cur_in <= row_in + step_in;
              row_in <= row_in + step_in;
              cur_out <= row_out + step_out;
              row_out <= row_out + step_out;
              row_slot <= row_slot + step_slot;
              inner_left <= inner_left - COUNT_W'(rows_cmd);
              run_left <= run_bytes;
            end else if (!outer_end) begin
              cur_in <= outer_in + outer_in_pitch;
              row_in <= outer_in + outer_in_pitch;
              outer_in <= outer_in + outer_in_pitch;
              cur_out <= outer_out + outer_out_pitch;
              row_out <= outer_out + outer_out_pitch;
              outer_out <= outer_out + outer_out_pitch;
              row_slot <= outer_slot + outer_slot_step;
              outer_slot <= outer_slot + outer_slot_step;
              inner_left <= inner_count;
              outer_left <= outer_left - 1'b1;
              run_left <= run_bytes;
            end else begin
              // softmax passes: MAX(0), SUM(0), then MAX(g), OUT(g - 1), SUM(g), and OUT(G - 1)
              state <= W_PASS;
              case (pass)
                PASS_MAX: begin
                  pass <= prev_valid ? PASS_OUT : PASS_SUM;
                  use_prev <= prev_valid;
                end
                PASS_OUT: begin
                  pass <= PASS_SUM;
                  use_prev <= 1'b0;
                  if (!cur_valid) begin
                    state <= W_IDLE;
                    walk_done <= 1'b1;
                    walk_done_plan <= plan;
                    walk_layer <= walk_layer + 1'b1;
                  end
                end
                PASS_SUM: begin
                  prev <= cur;
                  prev_valid <= 1'b1;
                  if (cur_more) begin
                    pass <= PASS_MAX;
                    use_prev <= 1'b0;
                    state <= W_GROUP;
                  end else begin
                    cur_valid <= 1'b0;
                    pass <= PASS_OUT;
                    use_prev <= 1'b1;
                  end
                end
                default: begin
                  state <= W_IDLE;
                  walk_done <= 1'b1;
                  walk_done_plan <= plan;
                  walk_layer <= walk_layer + 1'b1;
                end
              endcase
            end
          end
        end

        default: state <= W_IDLE;
      endcase
    end
  end

endmodule
