module tb_nlu_seq;
  import gw_pkg::*;
  import gw_nlu_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  gw_nlu_desc_if desc ();
  gw_rd_req_if rd_req ();
  gw_wr_req_if wr_req ();
  gw_dma_ctl_if dma_ctl ();
  gw_nlu_cmd_if cmd ();
  gw_nlu_retire_if retire ();
  gw_nlu_eval_if eval ();

  gw_nlu_seq u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .desc(desc.seq),
      .rd_req(rd_req.seq),
      .wr_req(wr_req.seq),
      .dma_ctl(dma_ctl.seq),
      .cmd(cmd.seq),
      .retire(retire.seq),
      .eval(eval.seq)
  );

  // knobs
  string test = "walk";
  int seed = 1;
  int count = 30;
  int lat_min = 50;
  int lat_max = 300;
  int stall = 10;
  int errors = 0;
  longint now = 0;
  longint timeout = 3000000;

  function automatic int pick(int lo, int hi);
    return (hi <= lo) ? lo : lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) $display("ERROR @%0d: %s", now, msg);
  endfunction

  // one descriptor with its element map and what has been seen of it
  class desc_c;
    nlu_desc_t d;
    int b;
    int n;
    int layer;
    int unsigned in_map[int unsigned];
    int max_group[];
    int sum_seen[];
    int out_seen[];
    int elem_seen[];
    int written[];
    int slot_of[];
    int vec_group[int];
    int vec_slot[int];
    int slot_vec[int];
    int group_sset[int];
    int group_slots[int];
    // pass order: the open MAX pass, then the SUM and OUT passes still due in the phase after it
    bit started;
    int groups;
    bit max_open;
    bit sum_due;
    bit sum_open;
    int sum_group;
    longint sum_bytes;
    bit out_due;
    bit out_open;
    int out_group;
    longint out_bytes;
    bit last_out;
    bit passes_over;
    bit walk_over;
    // timing and counts
    longint popped_at = -1;
    longint first_rd = -1;
    longint first_wr = -1;
    longint last_rd_data = 0;
    longint first_r_beat = -1;
    longint last_wr_done = 0;
    longint fill_at = -1;
    longint last_retire_at = -1;
    int cmds;
    int retired;
    int sat;
    bit filled;
    int read_beats;
    int write_beats;

    function new(nlu_desc_t dd);
      d = dd;
      b = d.out16 ? 2 : 1;
      n = int'(d.channels) * int'(d.height) * int'(d.width);
      max_group = new[n];
      sum_seen = new[n];
      out_seen = new[n];
      elem_seen = new[n];
      written = new[n];
      slot_of = new[n];
      foreach (max_group[e]) max_group[e] = -1;
      for (int e = 0; e < n; e++) begin
        in_map[in_addr(e)] = e;
      end
    endfunction

    function int unsigned in_addr(int e);
      int x = e % int'(d.width);
      int y = (e / int'(d.width)) % int'(d.height);
      int c = e / (int'(d.width) * int'(d.height));
      return d.in_base + c * d.in_ch_pitch + y * d.in_row_pitch + x;
    endfunction

    function int unsigned out_addr(int e);
      int x = e % int'(d.width);
      int y = (e / int'(d.width)) % int'(d.height);
      int c = e / (int'(d.width) * int'(d.height));
      return d.out_base + c * d.out_ch_pitch + y * d.out_row_pitch + b * x;
    endfunction

    function int vector(int e);
      if (d.func == FUNC_SOFTMAX_C) return e % (int'(d.width) * int'(d.height));
      return e / (int'(d.width) * int'(d.height));
    endfunction
  endclass

  desc_c by_layer[QUEUE_DEPTH];
  desc_c pushed[$];
  desc_c pushq[$];
  int push_layer = 0;
  int record_index = 0;

  // ranges and descriptors
  function automatic nlu_desc_t make_desc(nlu_func_e func, int c, int h, int w, bit out16,
                                          int unsigned in_base, int unsigned out_base, int in_style,
                                          int out_style);
    nlu_desc_t d;
    int b = out16 ? 2 : 1;
    d = '0;
    d.func = func;
    d.out16 = out16;
    d.q = 4'(pick(0, 15));
    d.zx = 8'(pick(0, 255));
    d.zy = out16 ? 16'(pick(0, 65535)) : 16'(pick(-128, 127));
    d.m = 16'(pick(1, 65535));
    d.k = 5'(pick(0, 31));
    d.tag = 16'(pick(0, 65535));
    d.width = MAP_W'(w);
    d.height = MAP_W'(h);
    d.channels = CH_W'(c);
    d.in_base = in_base;
    d.out_base = out_base;
    case (in_style)
      0: begin
        d.in_row_pitch = w;
        d.in_ch_pitch  = h * w;
      end
      1: begin
        d.in_ch_pitch  = w;
        d.in_row_pitch = c * w;
      end
      2: begin
        d.in_row_pitch = w + pick(1, 40);
        d.in_ch_pitch  = h * d.in_row_pitch + pick(0, 40);
      end
      default: begin
        d.in_ch_pitch  = w + pick(1, 40);
        d.in_row_pitch = c * d.in_ch_pitch + pick(0, 40);
      end
    endcase
    case (out_style)
      0: begin
        d.out_row_pitch = b * w;
        d.out_ch_pitch  = h * b * w;
      end
      1: begin
        d.out_ch_pitch  = b * w;
        d.out_row_pitch = c * b * w;
      end
      2: begin
        d.out_row_pitch = b * w + pick(1, 40);
        d.out_ch_pitch  = h * d.out_row_pitch + pick(0, 40);
      end
      default: begin
        d.out_ch_pitch  = b * w + pick(1, 40);
        d.out_row_pitch = c * d.out_ch_pitch + pick(0, 40);
      end
    endcase
    d.in_last  = d.in_base + (c - 1) * d.in_ch_pitch + (h - 1) * d.in_row_pitch + w - 1;
    d.out_last = d.out_base + (c - 1) * d.out_ch_pitch + (h - 1) * d.out_row_pitch + b * w - 1;
    return d;
  endfunction

  function automatic bit meet(int unsigned a0, int unsigned a1, int unsigned b0, int unsigned b1);
    return a0 <= b1 && b0 <= a1;
  endfunction

  function automatic void push(nlu_desc_t d);
    desc_c item;
    d.layer = LAYER_W'(push_layer);
    push_layer++;
    item = new(d);
    item.layer = int'(d.layer);
    pushed.push_back(item);
    pushq.push_back(item);
  endfunction

  `include "tb_nlu_seq_models.svh"
  `include "tb_nlu_seq_checks.svh"
  `include "tb_nlu_seq_tests.svh"

endmodule
