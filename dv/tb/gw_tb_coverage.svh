// sampling hooks of the environment and the AXI monitor, which each testbench implements
class gw_tb_sampler;
  virtual function void sample_push(bit [31:0] words[12], int code, int slots);
  endfunction

  virtual function void sample_record(int record_cause, bit [31:0] count);
  endfunction

  virtual function void sample_read(bit [31:0] address, int burst_beats, int in_flight);
  endfunction

  virtual function void sample_write(bit [31:0] address, int burst_beats, int in_flight);
  endfunction

  virtual function void sample_strobe(bit [15:0] strobe, int beat, int length);
  endfunction

  virtual function void sample_response(bit [1:0] response);
  endfunction

  virtual function void sample_event(int kind);
  endfunction
endclass

class gw_tb_coverage extends gw_tb_sampler;
  int kernel;
  int stride;
  bit pool;
  bit [3:0] pads;
  int kernel_pad;
  int width;
  int height;
  int channels;
  int out_channels;
  bit in_dense;
  bit out_dense;
  bit [3:0] in_offset;
  bit [3:0] out_offset;
  bit [31:0] in_row_pitch;
  bit [31:0] out_row_pitch;
  bit right_pad_read;
  int pending;
  int check;
  int cause;
  bit saturated;
  int beats;
  int outstanding;
  bit page_end;
  int strobe_kind;
  bit [1:0] resp;
  int event_kind;

  covergroup layer_cg;
    kernel_cp: coverpoint kernel {bins conv3x3 = {0}; bins conv1x1 = {1}; bins depthwise = {2};}
    stride_cp: coverpoint stride {bins one = {1}; bins two = {2};}
    pool_cp: coverpoint pool;
    pad_cp: coverpoint pads {bins none = {0}; bins all = {15}; bins some = {[1 : 14]};}
    width_cp: coverpoint width {
      bins one = {1};
      bins narrow = {[2 : 15]};
      bins middling = {[16 : 63]};
      bins wide = {[64 : 511]};
      bins widest = {512};
    }
    odd_width_cp: coverpoint width[0];
    height_cp: coverpoint height {bins one = {1}; bins short = {[2 : 15]}; bins tall = {[16 : 512]};}
    channels_cp: coverpoint channels {
      bins one = {1};
      bins under_chunk = {[2 : 3]};
      bins chunk = {4};
      bins several = {[5 : 35]};
      bins wide_chunk = {36};
      bins many = {[37 : 1023]};
      bins most = {1024};
    }
    groups_cp: coverpoint (out_channels + 15) / 16 {bins one = {1}; bins few = {[2 : 63]}; bins most = {64};}
    partial_group_cp: coverpoint out_channels % 16 != 0;
    in_dense_cp: coverpoint in_dense;
    out_dense_cp: coverpoint out_dense;
    in_aligned_cp: coverpoint in_offset == 0;
    out_aligned_cp: coverpoint out_offset == 0;
    kernel_stride: cross kernel_cp, stride_cp;
    kernel_pool: cross kernel_cp, pool_cp;
    // 1x1 with padding is refused at push, so only the possible pairs are bins
    kernel_pad_cp: coverpoint kernel_pad {
      bins conv3x3_none = {0};
      bins conv3x3_some = {1};
      bins conv3x3_all = {2};
      bins conv1x1_none = {3};
      bins depthwise_none = {6};
      bins depthwise_some = {7};
      bins depthwise_all = {8};
    }
    stride_odd_width: cross stride_cp, odd_width_cp;

    // corner cases that a cross cannot single out
    odd_right_pad_cp: coverpoint stride == 2 && width[0] && right_pad_read {bins read = {1};}
    in_unaligned_rows_cp: coverpoint in_offset != 0 && in_row_pitch[3:0] != 0 {
      bins unaligned = {1};
    }
    out_unaligned_rows_cp: coverpoint out_offset != 0 && out_row_pitch[3:0] != 0 {
      bins unaligned = {1};
    }
  endgroup

  covergroup push_cg;
    check_cp: coverpoint check {bins accepted = {0}; bins refused[] = {[1 : 9]};}
    pending_cp: coverpoint pending {bins depth[] = {[0 : 8]};}
  endgroup

  covergroup record_cg;
    cause_cp: coverpoint cause {bins cause[] = {[0 : 6]};}
    saturated_cp: coverpoint saturated;
  endgroup

  covergroup read_cg;
    beats_cp: coverpoint beats {bins one = {1}; bins some = {[2 : 31]}; bins most = {32};}
    outstanding_cp: coverpoint outstanding {
      bins one = {1};
      bins few = {[2 : 8]};
      bins many = {[9 : 15]};
      bins most = {16};
    }
    page_end_cp: coverpoint page_end;
  endgroup

  covergroup write_cg;
    beats_cp: coverpoint beats {bins one = {1}; bins some = {[2 : 63]}; bins most = {64};}
    outstanding_cp: coverpoint outstanding {bins one = {1}; bins few = {[2 : 7]}; bins most = {8};}
    page_end_cp: coverpoint page_end;
  endgroup

  covergroup strobe_cg;
    strobe_cp: coverpoint strobe_kind {bins none = {0}; bins partial = {1}; bins full = {2};}
  endgroup

  covergroup response_cg;
    resp_cp: coverpoint resp {bins okay = {0}; bins slverr = {2}; bins decerr = {3};}
  endgroup

  // 0 abort while idle, 1 abort while reading, 2 abort inside a write burst, 3 reset in traffic,
  // 4 abort on a quiet bus with slots taken
  covergroup event_cg;
    event_cp: coverpoint event_kind {bins kind[] = {[0 : 4]};}
  endgroup

  function new();
    layer_cg = new();
    push_cg = new();
    record_cg = new();
    read_cg = new();
    write_cg = new();
    strobe_cg = new();
    response_cg = new();
    event_cg = new();
  endfunction

  virtual function void sample_push(bit [31:0] words[12], int code, int slots);
    int k = words[10][1:0] == 1 ? 1 : 3;
    int conv_height;
    int conv_width;
    int last_column;
    check = code;
    pending = slots;
    push_cg.sample();
    if (code != 0) return;
    kernel = int'(words[10][1:0]);
    stride = words[10][4] ? 2 : 1;
    pool = words[10][5];
    pads = words[10][11:8];
    kernel_pad = 3 * kernel + (pads == 0 ? 0 : pads == 15 ? 2 : 1);
    width = int'(words[8][9:0]);
    height = int'(words[8][25:16]);
    channels = int'(words[9][10:0]);
    out_channels = int'(words[9][26:16]);
    conv_height = (height + pads[0] + pads[1] - k) / stride + 1;
    conv_width = (width + pads[2] + pads[3] - k) / stride + 1;

    // pooling drops an odd last column, and with it the read of the right padding
    last_column = pool ? 2 * (conv_width / 2) - 1 : conv_width - 1;
    right_pad_read = pads[3] && stride * last_column - int'(pads[2]) + k - 1 == width;

    if (pool) begin
      conv_height /= 2;
      conv_width /= 2;
    end
    in_dense = words[4] == 32'(width) && words[5] == words[4] * 32'(height);
    out_dense = words[6] == 32'(conv_width) && words[7] == words[6] * 32'(conv_height);
    in_offset = words[0][3:0];
    out_offset = words[1][3:0];
    in_row_pitch = words[4];
    out_row_pitch = words[6];
    layer_cg.sample();
  endfunction

  virtual function void sample_record(int record_cause, bit [31:0] count);
    cause = record_cause;
    saturated = count != 0;
    record_cg.sample();
  endfunction

  virtual function void sample_read(bit [31:0] address, int burst_beats, int in_flight);
    beats = burst_beats;
    outstanding = in_flight;
    page_end = int'(address[11:0]) + 16 * burst_beats == 4096;
    read_cg.sample();
  endfunction

  virtual function void sample_write(bit [31:0] address, int burst_beats, int in_flight);
    beats = burst_beats;
    outstanding = in_flight;
    page_end = int'(address[11:0]) + 16 * burst_beats == 4096;
    write_cg.sample();
  endfunction

  virtual function void sample_strobe(bit [15:0] strobe, int beat, int length);
    strobe_kind = strobe == 0 ? 0 : strobe == 16'hffff ? 2 : 1;
    strobe_cg.sample();
  endfunction

  virtual function void sample_response(bit [1:0] response);
    resp = response;
    response_cg.sample();
  endfunction

  virtual function void sample_event(int kind);
    event_kind = kind;
    event_cg.sample();
  endfunction
endclass
