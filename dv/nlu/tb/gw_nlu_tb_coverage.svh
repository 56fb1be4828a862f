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
  int slots;
  bit malformed;
  int cause;
  int record_func;
  bit saturated;
  bit [1:0] error_kind;
  bit earlier_running;
  int cancelled_after;
  bit reads_output;
  bit writes_input;
  bit beside_traffic;
  int burst_beats;
  int in_flight;
  bit page_end;
  bit first_partial;
  bit last_partial;
  int irq_event;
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
  longint inputs_low[$];
  longint inputs_high[$];

  // set by the environment every cycle
  bit bus_busy;

  // CANCELLED records after the failing one, until the next wait for idle
  bit error_open;
  int error_cancelled;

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
    slots_cp: coverpoint slots {bins taken[] = {[0 : 8]};}
    malformed_full_cp: coverpoint malformed iff (check == 2) {bins malformed = {1};}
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
    func_cp: coverpoint record_func {
      bins sigmoid = {FUNC_SIGMOID};
      bins tanh = {FUNC_TANH};
      bins softmax_c = {FUNC_SOFTMAX_C};
      bins softmax_s = {FUNC_SOFTMAX_S};
    }
    cause_func: cross cause_cp, func_cp;
  endgroup

  covergroup refusal_cancel_cg;
    cancelled_cp: coverpoint cause {bins by_check_1 = {6};}
  endgroup

  covergroup error_cg;
    error_cp: coverpoint error_kind {
      bins read_slverr = {0};
      bins read_decerr = {1};
      bins write_slverr = {2};
      bins write_decerr = {3};
    }
    earlier_cp: coverpoint earlier_running {bins earlier_running = {1};}
  endgroup

  covergroup cancel_cg;
    cancelled_cp: coverpoint cancelled_after {
      bins none = {0};
      bins one = {1};
      bins several = {[2 : 8]};
    }
  endgroup

  // sampled at every accepted push
  covergroup order_cg;
    reads_output_cp: coverpoint reads_output {bins reads_output = {1};}
    writes_input_cp: coverpoint writes_input {bins writes_input = {1};}
    beside_cp: coverpoint beside_traffic {bins beside_traffic = {1};}
  endgroup

  covergroup read_cg;
    length_cp: coverpoint burst_beats {
      bins one = {1};
      bins middle = {[2 : 31]};
      bins longest = {32};
    }
    outstanding_cp: coverpoint in_flight {
      bins one = {1};
      bins middle = {[2 : 15]};
      bins most = {16};
    }
    page_cp: coverpoint page_end {bins page_end = {1};}
  endgroup

  covergroup write_cg;
    length_cp: coverpoint burst_beats {
      bins one = {1};
      bins middle = {[2 : 63]};
      bins longest = {64};
    }
    outstanding_cp: coverpoint in_flight {bins one = {1}; bins middle = {[2 : 7]}; bins most = {8};}
  endgroup

  covergroup strobe_cg;
    first_cp: coverpoint first_partial {bins first_partial = {1};}
    last_cp: coverpoint last_partial {bins last_partial = {1};}
  endgroup

  // pin, edge and IRQ_ENABLE after the change
  covergroup irq_cg;
    event_cp: coverpoint irq_event {
      bins done_rise_alone = {IrqDoneRise + 1};
      bins done_rise_both = {IrqDoneRise + 3};
      bins done_fall_cleared = {IrqDoneFall + 1, IrqDoneFall + 3};
      bins done_fall_disabled = {IrqDoneFall + 0, IrqDoneFall + 2};
      bins error_rise_alone = {IrqErrorRise + 2};
      bins error_rise_both = {IrqErrorRise + 3};
      bins error_fall_cleared = {IrqErrorFall + 2, IrqErrorFall + 3};
      bins error_fall_disabled = {IrqErrorFall + 0, IrqErrorFall + 1};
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

  localparam int IrqDoneRise = 0;
  localparam int IrqDoneFall = 4;
  localparam int IrqErrorRise = 8;
  localparam int IrqErrorFall = 12;

  function new();
    desc_cg = new();
    push_cg = new();
    record_cg = new();
    refusal_cancel_cg = new();
    error_cg = new();
    cancel_cg = new();
    abort_cg = new();
    order_cg = new();
    read_cg = new();
    write_cg = new();
    strobe_cg = new();
    irq_cg = new();
  endfunction

  // the push checks 3 to 7 on the staging words, enough to tell a malformed push refused with 2
  function bit malformed_words(bit [31:0] words[12]);
    gw_nlu_tb_desc desc = new();
    desc.unpack(words);
    if ((words[6] & ~32'h03ff_03ff) != 0 || (words[7] & ~32'h0000_07ff) != 0 ||
        (words[8] & ~32'h00ff_1f17) != 0 || (words[9] & ~32'h003f_ffff) != 0 ||
        (words[10] & ~32'h0000_ffff) != 0 || (words[11] & ~32'h0000_ffff) != 0)
      return 1;
    if (words[8][2:0] >= 4) return 1;
    if (desc.width == 0 || desc.width > 512 || desc.height == 0 || desc.height > 512 ||
        desc.channels == 0 || desc.channels > 1024)
      return 1;
    if (desc.scale_m == 0 || desc.scale_k > 31 || desc.q > 15) return 1;
    return !desc.out16 && (desc.zy < -128 || desc.zy > 127);
  endfunction

  virtual function void sample_push(bit [31:0] words[12], int code, int slots);
    gw_nlu_tb_desc desc = new();
    check = code;
    this.slots = slots;
    malformed = code == 2 && malformed_words(words);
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

    // order against the last four descriptors
    reads_output = chained;
    writes_input = 0;
    foreach (inputs_low[i])
      if (desc.out_last() >= inputs_low[i] && longint'(desc.out_base) <= inputs_high[i])
        writes_input = 1;
    beside_traffic = bus_busy && !reads_output && !writes_input;
    order_cg.sample();
    outputs_low.push_back(longint'(desc.out_base));
    outputs_high.push_back(desc.out_last());
    inputs_low.push_back(longint'(desc.in_base));
    inputs_high.push_back(desc.in_last());
    if (outputs_low.size() > 4) begin
      void'(outputs_low.pop_front());
      void'(outputs_high.pop_front());
      void'(inputs_low.pop_front());
      void'(inputs_high.pop_front());
    end
  endfunction

  virtual function void sample_read(bit [31:0] address, int burst_beats, int in_flight);
    this.burst_beats = burst_beats;
    this.in_flight = in_flight;
    page_end = ((longint'(address) + 16 * burst_beats) & 64'hfff) == 0;
    read_cg.sample();
  endfunction

  virtual function void sample_write(bit [31:0] address, int burst_beats, int in_flight);
    this.burst_beats = burst_beats;
    this.in_flight = in_flight;
    write_cg.sample();
  endfunction

  virtual function void sample_strobe(bit [15:0] strobe, int beat, int length);
    first_partial = beat == 0 && strobe != 16'hffff;
    last_partial = beat == length - 1 && strobe != 16'hffff;
    strobe_cg.sample();
  endfunction

  function void sample_irq(bit is_error, bit rising, bit [1:0] enable);
    irq_event = (is_error ? IrqErrorRise : IrqDoneRise) + (rising ? 0 : 4) + int'(enable);
    irq_cg.sample();
  endfunction

  function void sample_record_func(int record_cause, int function_code);
    cause = record_cause;
    record_func = function_code;
    record_cg.sample();
  endfunction

  function void sample_cancel_by_refusal();
    cause = 6;
    refusal_cancel_cg.sample();
  endfunction

  // once the records of a segment are in, the CANCELLED records behind its failing one
  function void sample_segment_end();
    if (error_open) begin
      cancelled_after = error_cancelled;
      cancel_cg.sample();
    end
    error_open = 0;
  endfunction

  virtual function void sample_record(int record_cause, bit [31:0] count);
    cause = record_cause;
    saturated = count != 0;
    if (error_open && record_cause == 6) error_cancelled++;
    if (!error_open && record_cause inside {3, 4}) begin
      error_open = 1;
      error_cancelled = 0;
    end
    if (abort_open && record_cause != 0) abort_ended++;
    if (abort_open && record_cause == 6) abort_cancelled++;
  endfunction

  function void sample_error(bit is_write, bit [1:0] response, bit earlier);
    error_kind = {is_write, response[0]};
    earlier_running = earlier;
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

  // a reset loses the records of the abort and of an error drain
  function void forget_abort();
    abort_open = 0;
    error_open = 0;
  endfunction
endclass
