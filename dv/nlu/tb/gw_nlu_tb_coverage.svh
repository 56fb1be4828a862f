typedef enum int {
  ABORT_RECORD,
  ABORT_WRITE,
  ABORT_ENDED
} gw_nlu_tb_abort_sample_e;

class gw_nlu_tb_coverage extends gw_tb_sampler;
  int func;
  int layout;
  bit out16;
  int q;
  int scale_m;
  int scale_k;
  int zx;
  int zy_kind;
  bit in_place;
  bit chained;
  int width;
  int height;
  int channels;
  int vector_length;
  bit in_base_aligned;
  bit out_base_aligned;
  bit in_pitch_aligned;
  bit out_pitch_aligned;
  int check;
  int cause;
  bit saturated;
  bit [1:0] error_kind;
  int aborted;
  bit error_drain;
  bit in_write_burst;
  int pending;
  int queued;
  gw_nlu_tb_abort_sample_e abort_sample;

  // records that the last abort ended, counted until the next wait for idle
  bit abort_open;
  bit abort_in_drain;
  int abort_ended;
  int abort_cancelled;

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
    q_cp: coverpoint q {
      bins zero = {0};
      bins low = {[1 : 6]};
      bins seven = {7};
      bins high = {[8 : 14]};
      bins fifteen = {15};
    }
    m_cp: coverpoint scale_m {bins one = {1}; bins middle = {[2 : 65534]}; bins largest = {65535};}
    k_cp: coverpoint scale_k {bins zero = {0}; bins middle = {[1 : 30]}; bins largest = {31};}
    zx_cp: coverpoint zx {bins lowest = {-128}; bins middle = {[-127 : 126]}; bins highest = {127};}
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
    height_cp: coverpoint height {bins one = {1}; bins middling = {[2 : 511]}; bins tallest = {512};}
    channels_cp: coverpoint channels {
      bins one = {1};
      bins few = {[2 : 63]};
      bins many = {[64 : 1023]};
      bins deepest = {1024};
    }
    vector_cp: coverpoint vector_length iff (func >= FUNC_SOFTMAX_C) {
      bins one = {1};
      bins short_vector = {[2 : 1024]};
      bins long_vector = {[1025 : 262143]};
      bins longest = {262144};
    }
    in_base_cp: coverpoint in_base_aligned {bins unaligned = {0}; bins aligned = {1};}
    out_base_cp: coverpoint out_base_aligned {bins unaligned = {0}; bins aligned = {1};}
    in_pitch_cp: coverpoint in_pitch_aligned {bins unaligned = {0}; bins aligned = {1};}
    out_pitch_cp: coverpoint out_pitch_aligned {bins unaligned = {0}; bins aligned = {1};}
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

  // Sampled at every ABORTED record, at every abort write and once the records of an abort are
  // in. Pending and queued descriptors are counted from those records, because the ports show
  // STATUS.PENDING only when it is polled.
  covergroup abort_cg;
    running_cp: coverpoint aborted iff (abort_sample == ABORT_RECORD) {
      bins one = {1};
      bins two = {2};
    }
    error_drain_cp: coverpoint error_drain iff (abort_sample == ABORT_WRITE) {
      bins during_error_drain = {1};
    }
    write_burst_cp: coverpoint in_write_burst iff (abort_sample == ABORT_WRITE) {
      bins inside_write_burst = {1};
    }
    pending_cp: coverpoint pending iff (abort_sample == ABORT_ENDED) {
      bins none = {0};
      bins one = {1};
      bins several = {[2 : 8]};
    }
    queued_cp: coverpoint queued iff (abort_sample == ABORT_ENDED && !error_drain) {
      bins queued = {[1 : 8]};
    }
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
    scale_m = desc.scale_m;
    scale_k = desc.scale_k;
    zx = desc.zx;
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
    height = desc.height;
    channels = desc.channels;
    vector_length = func == FUNC_SOFTMAX_C ? channels : width * height;
    in_base_aligned = desc.in_base[3:0] == 0;
    out_base_aligned = desc.out_base[3:0] == 0;
    in_pitch_aligned = desc.in_row_pitch[3:0] == 0;
    out_pitch_aligned = desc.out_row_pitch[3:0] == 0;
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
    if (abort_open && record_cause != 0) abort_ended++;
    if (abort_open && record_cause == 6) abort_cancelled++;
  endfunction

  function void sample_error(bit is_write, bit [1:0] response);
    error_kind = {is_write, response[0]};
    error_cg.sample();
  endfunction

  function void sample_aborted(int count);
    aborted = count;
    abort_sample = ABORT_RECORD;
    abort_cg.sample();
  endfunction

  // Every descriptor pending when the abort takes effect gets a record other than OK, and those
  // still queued get CANCELLED. An abort that meets an error drain counts from its first write.
  function void sample_abort_write(bit in_error_drain, bit inside_burst);
    error_drain = in_error_drain;
    in_write_burst = inside_burst;
    abort_sample = ABORT_WRITE;
    abort_cg.sample();
    if (!abort_open) begin
      abort_open = 1;
      abort_in_drain = in_error_drain;
      abort_ended = 0;
      abort_cancelled = 0;
    end
  endfunction

  function void sample_abort_end();
    if (!abort_open) return;
    pending = abort_ended;
    queued = abort_cancelled;
    error_drain = abort_in_drain;
    abort_sample = ABORT_ENDED;
    abort_cg.sample();
    abort_open = 0;
  endfunction

  // a reset loses the records of the abort
  function void forget_abort();
    abort_open = 0;
  endfunction
endclass
