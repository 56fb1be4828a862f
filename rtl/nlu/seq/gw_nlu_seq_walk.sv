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
    W_RUN
  } state_e;

  // lead of the OUT pass over the SUM pass in input bytes, one command of either at most
  localparam int LEAD_W = PIECE_W + 1;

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
  logic prev_valid;
  logic cur_more;
  logic [MAP_W:0] group_rows;
  logic [COUNT_W-1:0] group_chans;

  // passes: ELEM, MAX and SUM on the main cursor, OUT on its own
  nlu_pass_e pass;
  logic main_on;
  logic out_on;
  logic main_setup;
  logic out_setup;
  logic main_step;
  logic out_step;
  logic main_busy;
  logic out_busy;
  logic main_valid;
  logic out_valid;
  logic main_last;
  logic out_last;
  logic [PIECE_W-1:0] main_bytes;
  logic [PIECE_W-1:0] out_bytes;
  issue_t main_issue;
  issue_t out_issue;

  // interleave: OUT input bytes less SUM input bytes less one, so the sign picks OUT on a tie
  logic signed [LEAD_W-1:0] lead;
  logic pick_out;
  logic pick_valid;
  logic pick_last;
  logic phase_end;
  logic needs_slot;
  logic start;

  assign plan = walk_layer[NLU_PLAN_W-1:0];
  assign busy = (state != W_IDLE);
  assign start = (state == W_IDLE) && alloc[plan] && descs[plan].layer == walk_layer
      && filled[plan] && read_go[plan] && !squash[walk_layer];

  // descriptor shape
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      classifier <= 1'b0;
      per_lane <= 1'b0;
      per_row <= 1'b0;
      fit_skip <= 1'b0;
      fit_command <= 1'b0;
      mode <= WALK_RUN;
      inner_rows <= 1'b0;
    end else begin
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
        band <= (SLOT_W + 1)'(band_rows(
            (MAP_W - LANE_IDX_W + 1)'(padded_width[MAP_W-1:LANE_IDX_W])
        ));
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

  // largest group under the byte limit, one bit a cycle
  assign fit_max = per_lane ? (SLOT_W + 1)'(band) : (SLOT_W + 1)'(GROUP_CHANS);
  assign fit_unit = per_lane ? RUN_W'(pixel_row_bytes) : RUN_W'(plane_bytes);
  assign fit_try = group_size | ((SLOT_W + 1)'(1) << fit_bit);
  assign fit_bytes_try = fit_bytes + ((RUN_W + SLOT_W + 1)'(fit_unit) << fit_bit);
  assign fit_fits = fit_try <= fit_max && fit_bytes_try <= (RUN_W + SLOT_W + 1)'(GROUP_BYTES_WIDE);

  // pass cursors
  assign main_setup = (state == W_PASS) && main_on;
  assign out_setup = (state == W_PASS) && out_on;

  gw_nlu_seq_cursor u_main_cursor (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .walk_layer(walk_layer),
      .d(d),
      .mode(mode),
      .inner_rows(inner_rows),
      .per_lane(per_lane),
      .tensor_bytes(tensor_bytes),
      .row_slot_step(row_slot_step),
      .chan_slot_step(chan_slot_step),
      .setup(main_setup),
      .setup_pass(pass),
      .setup_group(cur),
      .step(main_step),
      .busy(main_busy),
      .valid(main_valid),
      .last(main_last),
      .in_bytes(main_bytes),
      .issue(main_issue)
  );

  gw_nlu_seq_cursor u_out_cursor (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .walk_layer(walk_layer),
      .d(d),
      .mode(mode),
      .inner_rows(inner_rows),
      .per_lane(per_lane),
      .tensor_bytes(tensor_bytes),
      .row_slot_step(row_slot_step),
      .chan_slot_step(chan_slot_step),
      .setup(out_setup),
      .setup_pass(PASS_OUT),
      .setup_group(prev),
      .step(out_step),
      .busy(out_busy),
      .valid(out_valid),
      .last(out_last),
      .in_bytes(out_bytes),
      .issue(out_issue)
  );

  // command of this cycle
  assign pick_out = out_valid && (!main_valid || lead[LEAD_W-1]);
  assign pick_valid = pick_out || main_valid;
  assign pick_last = pick_out ? out_last : main_last;
  assign needs_slot = pick_out || (pass == PASS_ELEM);
  assign issue_fire = (state == W_RUN) && pick_valid && issue_ready && !squash[walk_layer]
      && (!needs_slot || slot_free);
  assign slot_take = issue_fire && needs_slot;
  assign main_step = issue_fire && !pick_out;
  assign out_step = issue_fire && pick_out;
  assign phase_end = issue_fire && pick_last && (pick_out ? !main_busy : !out_busy);

  always_comb begin
    issue = pick_out ? out_issue : main_issue;
    issue.cmd.oslot = slot_next;
  end

  // interleave
  always_ff @(posedge clk) begin
    if (!rst_n || flush || state == W_PASS) begin
      lead <= -LEAD_W'(1);
    end else if (issue_fire && main_valid && out_valid) begin
      lead <= pick_out ? lead + LEAD_W'(out_bytes) : lead - LEAD_W'(main_bytes);
    end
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
      main_on <= 1'b0;
      out_on <= 1'b0;
      prev_valid <= 1'b0;
      cur_more <= 1'b0;

      // loaded in W_MODE before use, but synthesis builds bit 0 from its own output, so it is
      // reset to be known in a netlist started from X
      fit_bit <= '0;

      // group state, cleared at reset only
      if (!rst_n) begin
        group_size <= '0;
        fit_bytes <= '0;
        rows_left <= '0;
        chans_left <= '0;
        cur <= '0;
        prev <= '0;
      end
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

        // At 16-bit output an OUT pass writes twice what it reads. Every OUT pass but the last
        // runs beside the next group's SUM pass, and the last one runs alone at the write
        // channel's rate, so groups are cut to keep it short. Planar bands are left whole,
        // because there the band sets the length of each read and shorter reads cost more than
        // the writes. Channel groups of a row-interleaved tensor also set the read length, so
        // they take the channels of one full OUT command instead, which keeps the reads and
        // the slots full.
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
          prev_valid <= 1'b0;
          pass <= d.func[1] ? PASS_MAX : PASS_ELEM;
          main_on <= 1'b1;
          out_on <= 1'b0;
          state <= W_GROUP;
        end

        W_GROUP: begin
          cur.in_offset <= next_in;
          cur.out_offset <= next_out;
          cur.rows <= group_rows;
          cur.chans <= group_chans;
          cur.sset <= sset_next;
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

        W_PASS: state <= W_RUN;

        // softmax passes: MAX(0), SUM(0), then MAX(g) and OUT(g - 1) beside SUM(g), and OUT(G - 1)
        W_RUN: begin
          if (phase_end) begin
            state <= W_PASS;
            if (!main_on || pass == PASS_ELEM) begin
              state <= W_IDLE;
              walk_done <= 1'b1;
              walk_done_plan <= plan;
              walk_layer <= walk_layer + 1'b1;
            end else if (pass == PASS_MAX) begin
              pass   <= PASS_SUM;
              out_on <= prev_valid;
            end else begin
              prev <= cur;
              prev_valid <= 1'b1;
              if (cur_more) begin
                pass   <= PASS_MAX;
                out_on <= 1'b0;
                state  <= W_GROUP;
              end else begin
                main_on <= 1'b0;
                out_on  <= 1'b1;
              end
            end
          end
        end

        default: state <= W_IDLE;
      endcase
    end
  end

endmodule
