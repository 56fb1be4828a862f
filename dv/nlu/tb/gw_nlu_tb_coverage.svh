class gw_nlu_tb_coverage extends gw_tb_sampler;
  int func;
  int layout;
  bit out16;
  int q;
  int zy_kind;
  bit in_place;
  bit chained;
  int width;
  int check;
  int cause;
  bit saturated;
  bit [1:0] error_kind;
  int aborted;
  bit error_drain;

  // outputs of the descriptors accepted so far, for the chain bin
  longint outputs_low[$];
  longint outputs_high[$];

  covergroup desc_cg;
    func_cp: coverpoint func {
      bins sigmoid = {FUNC_SIGMOID};
      bins tanh = {FUNC_TANH};
      bins softmax_c = {FUNC_SOFTMAX_C};
      bins softmax_s = {FUNC_SOFTMAX_S};
    }
    layout_cp: coverpoint layout {
      bins planar = {LAYOUT_PLANAR};
      bins rows = {LAYOUT_ROWS};
      bins other = {LAYOUT_OTHER};
    }
    out16_cp: coverpoint out16;
    func_layout_width: cross func_cp, layout_cp, out16_cp;
    q_cp: coverpoint q {bins zero = {0}; bins middle = {[1 : 14]}; bins fifteen = {15};}
    zy_cp: coverpoint zy_kind {
      bins min8 = {0};
      bins max8 = {1};
      bins min16 = {2};
      bins max16 = {3};
      bins other = {4};
    }
    in_place_cp: coverpoint in_place;
    chained_cp: coverpoint chained;
    width_cp: coverpoint width {
      bins one = {1};
      bins narrow = {[2 : 15]};
      bins middling = {[16 : 511]};
      bins widest = {512};
    }
  endgroup

  covergroup push_cg;
    check_cp: coverpoint check {bins accepted = {0}; bins refused[] = {[1 : 9]};}
  endgroup

  covergroup record_cg;
    cause_cp: coverpoint cause {
      bins ok = {0};
      bins slverr = {3};
      bins decerr = {4};
      bins aborted = {5};
      bins cancelled = {6};
    }
    saturated_cp: coverpoint saturated iff (cause == 0);
  endgroup

  covergroup error_cg;
    error_cp: coverpoint error_kind {
      bins read_slverr = {0};
      bins read_decerr = {1};
      bins write_slverr = {2};
      bins write_decerr = {3};
    }
  endgroup

  // ABORTED records of one abort, so the descriptors that were running when it came, and abort
  // writes during an error drain. Each sample leaves the other point outside its bins.
  covergroup abort_cg;
    running_cp: coverpoint aborted {bins one = {1}; bins two = {2};}
    error_drain_cp: coverpoint error_drain {bins during_error_drain = {1};}
  endgroup

  function new();
    desc_cg = new();
    push_cg = new();
    record_cg = new();
    error_cg = new();
    abort_cg = new();
  endfunction

  virtual function void sample_push(bit [31:0] words[12], int code, int slots);
    gw_nlu_tb_desc desc = new();
    check = code;
    push_cg.sample();
    if (code != 0) return;
    desc.unpack(words);
    func = desc.func;
    layout = desc.layout_in() == desc.layout_out() ? desc.layout_in() : LAYOUT_OTHER;
    out16 = desc.out16;
    q = desc.q;
    if (desc.zy == -128 && !desc.out16) zy_kind = 0;
    else if (desc.zy == 127 && !desc.out16) zy_kind = 1;
    else if (desc.zy == -32768) zy_kind = 2;
    else if (desc.zy == 32767) zy_kind = 3;
    else zy_kind = 4;
    in_place = desc.in_place();
    chained = 0;
    foreach (outputs_low[i])
      if (desc.in_last() >= outputs_low[i] && longint'(desc.in_base) <= outputs_high[i]) chained = 1;
    width = desc.width;
    desc_cg.sample();
    outputs_low.push_back(longint'(desc.out_base));
    outputs_high.push_back(desc.out_last());
    if (outputs_low.size() > 4) begin
      void'(outputs_low.pop_front());
      void'(outputs_high.pop_front());
    end
  endfunction

  virtual function void sample_record(int record_cause, bit [31:0] count);
    cause = record_cause;
    saturated = count != 0;
    record_cg.sample();
  endfunction

  function void sample_error(bit is_write, bit [1:0] response);
    error_kind = {is_write, response[0]};
    error_cg.sample();
  endfunction

  function void sample_aborted(int count);
    aborted = count;
    error_drain = 0;
    abort_cg.sample();
  endfunction

  function void sample_abort_write(bit in_error_drain);
    aborted = 0;
    error_drain = in_error_drain;
    abort_cg.sample();
  endfunction
endclass
