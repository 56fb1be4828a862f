// per-descriptor channel activity at the AXI ports, found by the address of every beat
class gw_nlu_tb_perf;
  localparam real BeatGoal = 1.25;
  localparam longint IdleGoal = 64;

  virtual gw_tb_axi_if vif;
  gw_nlu_tb_desc descs[$];
  longint first_ar[$];
  longint last_b[$];
  longint first_r[$];
  longint last_r[$];
  longint first_w[$];
  longint last_w[$];
  longint r_beats[$];
  longint w_beats[$];

  // cycles without a beat on each data channel so far, and their count at each descriptor's
  // first and last beat
  longint r_idle;
  longint w_idle;
  longint r_idle_first[$];
  longint r_idle_last[$];
  longint w_idle_first[$];
  longint w_idle_last[$];

  // bursts in flight, each with its descriptor
  bit [31:0] read_address[$];
  int read_beats[$];
  int read_desc[$];
  int read_done;
  bit [31:0] write_address[$];
  int write_beats[$];
  int write_owner;
  int write_done;
  bit aw_waiting;
  int response_desc[$];
  bit [31:0] response_address[$];
  int response_beats[$];
  bit read_error_noted;
  longint written[$];
  int bursts_open[$];

  // bursts that got SLVERR or DECERR, in the order of their responses
  bit [31:0] error_address[$];
  int error_beats[$];
  bit [1:0] error_resp[$];
  bit error_write[$];
  bit error_earlier;

  function new(virtual gw_tb_axi_if axi);
    vif = axi;
  endfunction

  function void add(gw_nlu_tb_desc desc);
    descs.push_back(desc);
    first_ar.push_back(-1);
    last_b.push_back(-1);
    first_r.push_back(-1);
    last_r.push_back(-1);
    first_w.push_back(-1);
    last_w.push_back(-1);
    r_beats.push_back(0);
    w_beats.push_back(0);
    written.push_back(0);
    bursts_open.push_back(0);
    r_idle_first.push_back(0);
    r_idle_last.push_back(0);
    w_idle_first.push_back(0);
    w_idle_last.push_back(0);
  endfunction

  // Descriptors that share a range are told apart by their writes: a beat belongs to the first
  // descriptor whose output bytes are not all written, and a read to the first one whose writes
  // are not all answered, because a later one reads that range only after those responses.
  function bit writes_done(int index);
    return written[index] >= longint'(descs[index].element_bytes()) * descs[index].width *
        descs[index].height * descs[index].channels && bursts_open[index] == 0;
  endfunction

  function int owner(bit [31:0] address, bit is_write);
    int first = -1;
    foreach (descs[i]) begin
      longint low = longint'(is_write ? descs[i].out_base : descs[i].in_base) & ~64'hf;
      longint high = is_write ? descs[i].out_last() : descs[i].in_last();
      if (longint'(address) < low || longint'(address) > high) continue;
      if (first < 0) first = i;
      if (is_write ? written[i] < longint'(descs[i].element_bytes()) * descs[i].width *
          descs[i].height * descs[i].channels : !writes_done(i))
        return i;
    end
    return first;
  endfunction

  // a reset drops every burst in flight
  function void forget_bursts();
    read_address.delete();
    read_beats.delete();
    read_desc.delete();
    read_done = 0;
    read_error_noted = 0;
    write_address.delete();
    write_beats.delete();
    write_done = 0;
    aw_waiting = 0;
    response_desc.delete();
    response_address.delete();
    response_beats.delete();
    foreach (bursts_open[i]) bursts_open[i] = 0;
  endfunction

  // whether a descriptor pushed before index still has bursts in flight
  function bit earlier_active(int index);
    foreach (read_desc[i]) if (read_desc[i] >= 0 && read_desc[i] < index) return 1;
    foreach (bursts_open[i]) if (i < index && bursts_open[i] > 0) return 1;
    return 0;
  endfunction

  function void note_error(int index, bit [31:0] address, int beats, bit [1:0] resp,
                           bit is_write);
    error_earlier = index > 0 && earlier_active(index);
    error_address.push_back(address);
    error_beats.push_back(beats);
    error_resp.push_back(resp);
    error_write.push_back(is_write);
  endfunction

  // whether a burst covers a 16-byte word of the descriptor's input or output rows
  function bit burst_of(int index, bit [31:0] address, int beats, bit is_write);
    gw_nlu_tb_desc desc;
    longint first = longint'(address) >> 4;
    longint last = (longint'(address) + 16 * beats - 1) >> 4;
    longint length;
    if (index < 0 || index >= descs.size()) return 0;
    desc = descs[index];
    length = is_write ? longint'(desc.element_bytes()) * desc.width : desc.width;
    for (int c = 0; c < desc.channels; c++)
      for (int y = 0; y < desc.height; y++) begin
        longint start = is_write ? longint'(desc.out_address(c, y, 0)) :
            longint'(desc.in_address(c, y, 0));
        if (start >> 4 <= last && (start + length - 1) >> 4 >= first) return 1;
      end
    return 0;
  endfunction

  function void step(longint cycle);
    int index;
    if (!vif.rst_n) forget_bursts();
    if (!vif.rst_n || descs.size() == 0) return;
    if (!(vif.rvalid && vif.rready)) r_idle++;
    if (!(vif.wvalid && vif.wready)) w_idle++;
    if (vif.arvalid && vif.arready) begin
      index = owner(vif.araddr, 0);
      read_address.push_back(vif.araddr);
      read_beats.push_back(int'(vif.arlen) + 1);
      read_desc.push_back(index);
      if (index >= 0 && first_ar[index] < 0) first_ar[index] = cycle;
    end
    if (vif.rvalid && vif.rready && read_desc.size() > 0) begin
      index = read_desc[0];
      if (vif.rresp[1] && !read_error_noted) begin
        note_error(index, read_address[0], read_beats[0], vif.rresp, 0);
        read_error_noted = 1;
      end
      if (index >= 0) begin
        if (first_r[index] < 0) begin
          first_r[index] = cycle;
          r_idle_first[index] = r_idle;
        end
        last_r[index] = cycle;
        r_idle_last[index] = r_idle;
        r_beats[index]++;
      end
      read_done++;
      if (read_done == read_beats[0]) begin
        void'(read_address.pop_front());
        void'(read_beats.pop_front());
        void'(read_desc.pop_front());
        read_done = 0;
        read_error_noted = 0;
      end
    end
    // W data can come ahead of its AW handshake, so a burst is known from its first AWVALID
    if (vif.awvalid && !aw_waiting) begin
      write_address.push_back(vif.awaddr);
      write_beats.push_back(int'(vif.awlen) + 1);
    end
    aw_waiting = vif.awvalid && !vif.awready;

    // a burst takes the owner of its first beat
    if (vif.wvalid && vif.wready && write_address.size() > 0) begin
      if (write_done == 0) begin
        index = owner(write_address[0], 1);
        write_owner = index;
        response_desc.push_back(index);
        response_address.push_back(write_address[0]);
        response_beats.push_back(write_beats[0]);
        if (index >= 0) bursts_open[index]++;
      end
      index = write_owner;
      if (index >= 0) begin
        if (first_w[index] < 0) begin
          first_w[index] = cycle;
          w_idle_first[index] = w_idle;
        end
        last_w[index] = cycle;
        w_idle_last[index] = w_idle;
        w_beats[index]++;
        written[index] += $countones(vif.wstrb);
      end
      write_done++;
      if (write_done == write_beats[0]) begin
        void'(write_address.pop_front());
        void'(write_beats.pop_front());
        write_done = 0;
      end
    end
    if (vif.bvalid && vif.bready && response_desc.size() > 0) begin
      index = response_desc.pop_front();
      if (vif.bresp[1])
        note_error(index, response_address[0], response_beats[0], vif.bresp, 1);
      void'(response_address.pop_front());
      void'(response_beats.pop_front());
      if (index >= 0) begin
        last_b[index] = cycle;
        bursts_open[index]--;
      end
    end
  endfunction

  // the write channel is the busier one for sigmoid and tanh at 16-bit output
  function bit write_bound(int index);
    return descs[index].out16 && !descs[index].softmax();
  endfunction

  // cycles per beat of the busier channel, from the first AR to the last B
  function void report_rate(int index);
    longint cycles = last_b[index] - first_ar[index] + 1;
    longint beats = write_bound(index) ? w_beats[index] : r_beats[index];
    real rate;
    if (first_ar[index] < 0 || last_b[index] < 0 || beats == 0) begin
      gw_tb_log::error($sformatf("descriptor %0d has no complete traffic to measure", index));
      return;
    end
    rate = real'(cycles) / real'(beats);
    $display("PERF cycles_per_beat_%0d %.3f", index, rate);
    $display("PERF %s_beats_%0d %0d", write_bound(index) ? "w" : "r", index, beats);
    if (rate > BeatGoal)
      gw_tb_log::error($sformatf("descriptor %0d takes %.3f cycles per %s beat, above %.2f",
                                 index, rate, write_bound(index) ? "W" : "R", BeatGoal));
  endfunction

  // idle cycles of the busier channel between two independent descriptors
  function void report_idle(int first, int second);
    check_gap_max(first, second, IdleGoal, write_bound(first));
  endfunction

  // idle cycles of one channel between two descriptors, printed without a goal
  function void report_gap(int first, int second, bit on_write);
    longint idle = on_write ? w_idle_first[second] - w_idle_last[first] :
        r_idle_first[second] - r_idle_last[first];
    if ((on_write ? last_w[first] : last_r[first]) < 0 ||
        (on_write ? first_w[second] : first_r[second]) < 0) begin
      gw_tb_log::error($sformatf("descriptors %0d and %0d have no beats to compare", first, second));
      return;
    end
    $display("PERF gap_%0d_%0d %0d", first, second, idle < 0 ? 0 : idle);
  endfunction

  // checks of a stimulus file, by descriptor number in file order
  function void check_beat_cycles(int index, real fraction, bit on_write, longint rec_cycles,
                                  bit unlimited = 0);
    longint beats = on_write ? w_beats[index] : r_beats[index];
    longint cycles = last_b[index] - first_ar[index] + 1;
    if (beats == 0 || first_ar[index] < 0 || last_b[index] < 0) begin
      gw_tb_log::error($sformatf("descriptor %0d has no complete traffic to measure", index));
      return;
    end
    $display("PERF cycles_per_beat_%0d %.3f", index, real'(cycles) / real'(beats));
    $display("PERF rec_cycles_per_beat_%0d %.3f", index, real'(rec_cycles) / real'(beats));
    if (!unlimited && real'(cycles) > fraction * real'(beats))
      gw_tb_log::error($sformatf("descriptor %0d: %0d cycles from its first AR to its last B %s",
                                 index, cycles, $sformatf("over %0d %s beats, above %.3f", beats,
                                 on_write ? "W" : "R", fraction)));
  endfunction

  function void check_gap_max(int first, int second, longint limit, bit on_write);
    longint idle;
    if ((on_write ? last_w[first] : last_r[first]) < 0 ||
        (on_write ? first_w[second] : first_r[second]) < 0) begin
      gw_tb_log::error($sformatf("descriptors %0d and %0d have no beats to compare", first, second));
      return;
    end
    idle = on_write ? w_idle_first[second] - w_idle_last[first] :
        r_idle_first[second] - r_idle_last[first];
    if (idle < 0) idle = 0;
    $display("PERF gap_%0d_%0d %0d", first, second, idle);
    if (idle > limit)
      gw_tb_log::error($sformatf("%s channel idles %0d cycles from descriptor %0d to %0d, above %0d",
                                 on_write ? "write" : "read", idle, first, second, limit));
  endfunction

  function void check_gap_min(int first, int second, longint limit);
    longint gap = first_ar[second] - last_b[first];
    $display("PERF b_to_ar_%0d_%0d %0d", first, second, gap);
    if (last_b[first] < 0 || first_ar[second] < 0)
      gw_tb_log::error($sformatf("descriptors %0d and %0d have no B and AR to compare", first,
                                 second));
    else if (gap < limit)
      gw_tb_log::error($sformatf("descriptor %0d reads %0d cycles after the last B of %0d, below %0d",
                                 second, gap, first, limit));
  endfunction

  // a reader of an earlier output reads nothing before that output's last write response
  function void report_dependent(int first, int second, int latency_floor);
    longint gap = first_r[second] - last_r[first] - 1;
    $display("PERF gap_%0d_%0d %0d", first, second, gap);
    $display("PERF ar_after_b_%0d_%0d %0d", first, second, first_ar[second] - last_b[first]);
    if (first_ar[second] <= last_b[first])
      gw_tb_log::error($sformatf("descriptor %0d reads at %0d before the last B of %0d at %0d",
                                 second, first_ar[second], first, last_b[first]));
    if (gap < latency_floor)
      gw_tb_log::error($sformatf("read gap of %0d cycles from %0d to %0d, below %0d", gap, first,
                                 second, latency_floor));
  endfunction
endclass
