// a negative saturation count is not checked
typedef struct {
  bit [15:0] tag;
  int cause;
  longint saturated;
} gw_tb_record_t;

typedef struct {
  bit [15:0] tag;
  int cause;
  bit [31:0] saturated;
  bit [31:0] active;
  bit [31:0] busy;
  bit [31:0] first_beat;
  bit [31:0] last_beat;
} gw_tb_rec_regs_t;

typedef struct {
  int first;
  int second;
  real fraction;
  longint limit;
} gw_tb_perf_t;

class gw_tb_scoreboard;
  bit [7:0] expected[bit [31:0]];
  int unsigned write_count[bit [31:0]];
  bit [31:0] may_low[$];
  bit [31:0] may_high[$];
  bit may_sorted = 1;
  gw_tb_record_t records[$];
  gw_tb_perf_t util_checks[$];
  gw_tb_perf_t gap_checks[$];
  longint beats_written;
  longint bytes_written;

  // error reporting of the current segment, which ends at a wait for idle or a reset
  int error_mark;
  int error_bursts_expected[$];
  bit segment_abort;

  function void expect_byte(bit [31:0] address, bit [7:0] value);
    expected[address] = value;
  endfunction

  function void allow(bit [31:0] low, bit [31:0] high);
    may_low.push_back(low);
    may_high.push_back(high);
    may_sorted = 0;
  endfunction

  // failed layers can add a range per output row, so the ranges are merged and searched
  function void sort_ranges();
    bit [63:0] ranges[$];
    bit [31:0] low[$];
    bit [31:0] high[$];
    foreach (may_low[i]) ranges.push_back({may_low[i], may_high[i]});
    ranges.sort();
    foreach (ranges[i]) begin
      if (high.size() > 0 && longint'(ranges[i][63:32]) <= longint'(high[$]) + 1) begin
        if (ranges[i][31:0] > high[$]) high[$] = ranges[i][31:0];
      end else begin
        low.push_back(ranges[i][63:32]);
        high.push_back(ranges[i][31:0]);
      end
    end
    may_low = low;
    may_high = high;
    may_sorted = 1;
  endfunction

  function bit may_write(bit [31:0] address);
    int first = 0;
    int last;
    if (!may_sorted) sort_ranges();
    last = may_low.size() - 1;
    while (first <= last) begin
      int middle = (first + last) / 2;
      if (address < may_low[middle]) last = middle - 1;
      else if (address > may_high[middle]) first = middle + 1;
      else return 1;
    end
    return 0;
  endfunction

  // drop the expectation of a range, used when a layer is lost to a reset
  function void forget(bit [31:0] low, bit [31:0] high);
    bit [31:0] address;
    allow(low, high);
    if (expected.first(address)) begin
      do begin
        if (address >= low && address <= high) write_count.delete(address);
      end while (expected.next(address));
    end
    for (longint a = low; a <= high; a++) expected.delete(32'(a));
  endfunction

  function void write_beat(bit [31:0] address, bit [127:0] data, bit [15:0] strobe);
    beats_written++;
    for (int i = 0; i < 16; i++) begin
      bit [31:0] byte_address;
      bit [7:0] value;
      if (!strobe[i]) continue;
      byte_address = {address[31:4], 4'(i)};
      value = data[i*8+:8];
      bytes_written++;
      if (expected.exists(byte_address)) begin
        write_count[byte_address]++;
        if (may_write(byte_address)) continue;
        if (write_count[byte_address] > 1)
          gw_tb_log::error($sformatf("byte %08h written %0d times", byte_address,
                                     write_count[byte_address]));
        else if (value != expected[byte_address])
          gw_tb_log::error($sformatf("byte %08h written %02h, expected %02h", byte_address, value,
                                     expected[byte_address]));
      end else if (!may_write(byte_address)) begin
        gw_tb_log::error($sformatf("write outside the output at %08h (value %02h)", byte_address,
                                   value));
      end
    end
  endfunction

  function void final_check(gw_tb_mem memory);
    bit [31:0] address;
    int missing;
    int wrong;
    if (!expected.first(address)) return;
    do begin
      bit [7:0] value = memory.read_byte(address);
      if (!may_write(address) && (!write_count.exists(address) || write_count[address] == 0)) begin
        if (missing < 8) gw_tb_log::error($sformatf("byte %08h never written", address));
        missing++;
      end else if (value != expected[address]) begin
        if (wrong < 8)
          gw_tb_log::error($sformatf("byte %08h holds %02h at the end, expected %02h", address,
                                     value, expected[address]));
        wrong++;
      end
    end while (expected.next(address));
    if (missing > 0) gw_tb_log::error($sformatf("%0d output bytes never written", missing));
    if (wrong > 0) gw_tb_log::error($sformatf("%0d output bytes wrong at the end", wrong));
  endfunction

  function void start_segment(int error_count);
    error_mark = error_count;
    segment_abort = 0;
  endfunction

  function void note_abort();
    segment_abort = 1;
  endfunction

  // A drain sets only the bit of the failing cause. An abort written in the segment can still set
  // ABORT when it finds no layer left, so that bit alone is accepted besides.
  function void check_error_registers(bit [15:0] tag, int cause, bit [31:0] status,
                                      bit [31:0] layer, bit [31:0] address,
                                      bit [31:0] error_addresses[$]);
    bit [31:0] own = 32'h1 << cause;
    bit [31:0] extra = status & ~own;
    bit [31:0] open;
    bit [31:0] bursts[$];
    bit bus = cause inside {3, 4};
    for (int i = error_mark; i < error_addresses.size(); i++) bursts.push_back(error_addresses[i]);

    if (!status[cause])
      gw_tb_log::error($sformatf("ERR_STATUS %02h lacks the bit of cause %0d", status, cause));
    if (extra != 0) begin
      if (segment_abort) open[5] = 1;
      if ((extra & ~open) != 0)
        gw_tb_log::error($sformatf("ERR_STATUS %02h after cause %0d, bits %02h are not its own",
                                   status, cause, extra & ~open));
      else
        gw_tb_log::info($sformatf("ERR_STATUS %02h after cause %0d holds the bit of a later abort",
                                  status, cause));
    end
    if (layer != {12'd0, 4'(cause), tag})
      gw_tb_log::error($sformatf("ERR_LAYER %08h, expected tag %04h cause %0d", layer, tag,
                                 cause));

    // the failing burst is one of the segment's error bursts
    if (!bus) begin
      if (address != 0) gw_tb_log::error($sformatf("ERR_ADDR %08h for cause %0d", address, cause));
    end else begin
      if (error_bursts_expected.size() > 0) begin
        int count = error_bursts_expected.pop_front();
        if (bursts.size() != count)
          gw_tb_log::error($sformatf("%0d bursts got an error response, the case expects %0d",
                                     bursts.size(), count));
      end
      if (bursts.size() == 0)
        gw_tb_log::error($sformatf("cause %0d without an error burst in the segment", cause));
      else if (bursts.size() == 1 && address != bursts[0])
        gw_tb_log::error($sformatf("ERR_ADDR %08h, the only error burst is at %08h", address,
                                   bursts[0]));
      else if (!(address inside {bursts}))
        gw_tb_log::error($sformatf("ERR_ADDR %08h is no burst of the segment that got an error",
                                   address));
    end
  endfunction

  function void clear();
    expected.delete();
    write_count.delete();
    may_low.delete();
    may_high.delete();
    may_sorted = 1;
    records.delete();
    util_checks.delete();
    gap_checks.delete();
  endfunction
endclass
