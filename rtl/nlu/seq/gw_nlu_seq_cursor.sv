module gw_nlu_seq_cursor
  import gw_pkg::*;
  import gw_nlu_pkg::*;
  import gw_nlu_seq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic [LAYER_W-1:0] walk_layer,

    // walk shape, of which the cursor reads only the fields that shape a pass
    /* verilator lint_off UNUSEDSIGNAL */
    input nlu_desc_t d,
    /* verilator lint_on UNUSEDSIGNAL */
    input walk_mode_e mode,
    input logic inner_rows,
    input logic per_lane,
    input logic [RUN_W-1:0] tensor_bytes,
    input logic [SLOT_W:0] row_slot_step,
    input logic [SLOT_W:0] chan_slot_step,

    // pass set-up
    input logic setup,
    input nlu_pass_e setup_pass,
    input group_t setup_group,

    // commands
    input logic step,
    output logic busy,
    output logic valid,
    output logic last,
    output logic [PIECE_W-1:0] in_bytes,
    output issue_t issue
);

  typedef enum logic [1:0] {
    C_IDLE,
    C_SIZE,
    C_STRIDE,
    C_RUN
  } state_e;

  state_e state;

  // pass
  nlu_pass_e pass;
  logic sset;
  logic [SLOT_W:0] group_slots;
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
  logic [PIECE_W-1:0] step_bytes;
  logic [COUNT_W+PIECE_W-1:0] inner_bytes;
  logic [RUN_W:0] out_run_bytes;
  logic [WPR_W-1:0] out_run_words;
  logic [STORE_AW-1:0] in_run_words;

  // position
  logic [ADDR_W-1:0] cur_in;
  logic [ADDR_W-1:0] cur_out;
  logic [ADDR_W-1:0] row_in;
  logic [ADDR_W-1:0] row_out;
  logic [ADDR_W-1:0] outer_in;
  logic [ADDR_W-1:0] outer_out;
  logic [SLOT_W:0] row_slot;
  logic [SLOT_W:0] outer_slot;
  logic [COUNT_W-1:0] inner_left;
  logic [COUNT_W+PIECE_W-1:0] inner_left_bytes;
  logic [COUNT_W-1:0] outer_left;
  logic [RUN_W-1:0] run_left;
  logic first;

  // command of this cycle
  logic [ROWS_W-1:0] cmd_rows;
  logic [ROW_BYTES_W-1:0] cmd_bytes;
  logic piece_end;
  logic inner_end;
  logic outer_end;

  assign busy = (state != C_IDLE);
  assign valid = (state == C_RUN);

  assign out_run_bytes = (RUN_W + 1)'(run_bytes) << wide_out;
  // only read when the run fits one slot, so the low bits hold the whole count
  assign out_run_words = WPR_W'(out_run_bytes[RUN_W:5]) + WPR_W'(out_run_bytes[4:0] != '0);
  // a read of several rows is never a piece, so its rows are whole runs
  assign in_run_words = STORE_AW'(run_bytes[RUN_W-1:5]) + STORE_AW'(run_bytes[4:0] != '0);

  assign piece_end = !piece || run_left <= RUN_W'(piece_bytes);
  assign inner_end = piece_end && (piece ? inner_left == COUNT_W'(1)
      : inner_left <= COUNT_W'(rows_cmd));
  assign outer_end = outer_left == COUNT_W'(1);
  assign last = inner_end && outer_end;
  assign cmd_rows = piece ? ROWS_W'(1)
      : (inner_left > COUNT_W'(rows_cmd)) ? ROWS_W'(rows_cmd) : ROWS_W'(inner_left);
  assign cmd_bytes = !piece ? ROW_BYTES_W'(run_bytes)
      : (run_left > RUN_W'(piece_bytes)) ? ROW_BYTES_W'(piece_bytes) : ROW_BYTES_W'(run_left);

  // input bytes of this command, kept without a multiplier on the issue path
  assign in_bytes = piece ? PIECE_W'(cmd_bytes)
      : (inner_left > COUNT_W'(rows_cmd)) ? step_bytes : PIECE_W'(inner_left_bytes);

  always_comb begin
    issue = '0;
    issue.plan = walk_layer[NLU_PLAN_W-1:0];
    issue.has_write = (pass == PASS_ELEM) || (pass == PASS_OUT);

    issue.rd.client = CLIENT_ACT;
    issue.rd.layer = walk_layer;
    issue.rd.base = cur_in;
    issue.rd.row_bytes = cmd_bytes;
    issue.rd.rows = cmd_rows;
    issue.rd.pitch = inner_in_pitch;
    issue.rd.dest = '0;
    issue.rd.store_step = in_run_words;

    issue.cmd.layer = walk_layer;
    issue.cmd.pass = pass;
    issue.cmd.tset = walk_layer[TSET_W-1:0];
    issue.cmd.sset = sset;
    issue.cmd.per_lane = per_lane;
    issue.cmd.group_first = first;
    issue.cmd.group_last = last;
    issue.cmd.slot_base = row_slot[SLOT_W-1:0];
    issue.cmd.slot_step = inner_slot_step;
    issue.cmd.group_slots = group_slots;
    issue.cmd.rows = cmd_rows;
    issue.cmd.row_bytes = cmd_bytes;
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

  // pass geometry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_bytes <= '0;
      inner_count <= '0;
      outer_count <= '0;
      piece <= 1'b0;
      piece_bytes <= '0;
      rows_cmd <= '0;
      step_in <= '0;
      step_out <= '0;
      step_slot <= '0;
      step_bytes <= '0;
    end else begin
      if (setup) begin
        sset <= setup_group.sset;
        group_slots <= setup_group.slots;
        wide_out <= d.out16 && ((setup_pass == PASS_ELEM) || (setup_pass == PASS_OUT));
        base_in <= d.in_base + setup_group.in_offset;
        base_out <= d.out_base + setup_group.out_offset;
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
            run_bytes <= RUN_W'(setup_group.rows) * RUN_W'(d.width);
            inner_count <= setup_group.chans;
            inner_in_pitch <= d.in_ch_pitch;
            inner_out_pitch <= d.out_ch_pitch;
            inner_slot_step <= chan_slot_step;
          end
          default: begin
            run_bytes <= RUN_W'(d.width);
            if (inner_rows) begin
              inner_count <= COUNT_W'(setup_group.rows);
              inner_in_pitch <= d.in_row_pitch;
              inner_out_pitch <= d.out_row_pitch;
              inner_slot_step <= row_slot_step;
              outer_count <= setup_group.chans;
              outer_in_pitch <= d.in_ch_pitch;
              outer_out_pitch <= d.out_ch_pitch;
              outer_slot_step <= chan_slot_step;
            end else begin
              inner_count <= setup_group.chans;
              inner_in_pitch <= d.in_ch_pitch;
              inner_out_pitch <= d.out_ch_pitch;
              inner_slot_step <= chan_slot_step;
              outer_count <= COUNT_W'(setup_group.rows);
              outer_in_pitch <= d.in_row_pitch;
              outer_out_pitch <= d.out_row_pitch;
              outer_slot_step <= row_slot_step;
            end
          end
        endcase
      end

      if (state == C_SIZE) begin
        piece <= out_run_bytes > (RUN_W + 1)'(PIECE_BYTES);
        piece_bytes <= wide_out ? PIECE_W'(PIECE_BYTES / 2) : PIECE_W'(PIECE_BYTES);
        rows_cmd <= (out_run_bytes > (RUN_W + 1)'(PIECE_BYTES)) ? WPR_W'(1) : rows_per_slot(
            out_run_words
        );
        // pieces count their bytes from cmd_bytes, so only a run that fits a slot matters here
        inner_bytes <= (COUNT_W + PIECE_W)'(inner_count) * (COUNT_W + PIECE_W)'(PIECE_W'(run_bytes));
      end

      if (state == C_STRIDE) begin
        step_in <= ADDR_W'(rows_cmd) * inner_in_pitch;
        step_out <= ADDR_W'(rows_cmd) * inner_out_pitch;
        step_slot <= (SLOT_W + 1)'(rows_cmd) * inner_slot_step;
        step_bytes <= PIECE_W'(rows_cmd) * PIECE_W'(run_bytes);
      end
    end
  end

  // position
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      state <= C_IDLE;
      first <= 1'b0;
      pass <= PASS_ELEM;

      // every field is loaded in C_STRIDE before use, but synthesis builds the hold term of
      // outer_left from its own output, so the position is reset to be known in a netlist
      // started from X
      cur_in <= '0;
      cur_out <= '0;
      row_in <= '0;
      row_out <= '0;
      outer_in <= '0;
      outer_out <= '0;
      row_slot <= '0;
      outer_slot <= '0;
      inner_left <= '0;
      inner_left_bytes <= '0;
      outer_left <= '0;
      run_left <= '0;
    end else begin
      case (state)
        C_IDLE: begin
          if (setup) begin
            pass  <= setup_pass;
            state <= C_SIZE;
          end
        end

        C_SIZE: state <= C_STRIDE;

        C_STRIDE: begin
          cur_in <= base_in;
          cur_out <= base_out;
          row_in <= base_in;
          row_out <= base_out;
          outer_in <= base_in;
          outer_out <= base_out;
          row_slot <= '0;
          outer_slot <= '0;
          inner_left <= inner_count;
          inner_left_bytes <= inner_bytes;
          outer_left <= outer_count;
          run_left <= run_bytes;
          first <= 1'b1;
          state <= C_RUN;
        end

        default: begin
          if (step) begin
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
              inner_left_bytes <= inner_left_bytes - (COUNT_W + PIECE_W)'(step_bytes);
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
              inner_left_bytes <= inner_bytes;
              outer_left <= outer_left - 1'b1;
              run_left <= run_bytes;
            end else begin
              state <= C_IDLE;
            end
          end
        end
      endcase
    end
  end

endmodule
