// idle array cycles by cause and AXI channel use, printed at the end of a perf case
module gw_tb_perf_monitor (
    input logic clk
);

  typedef enum int {
    CAUSE_LINE,
    CAUSE_SPACE,
    CAUSE_LOAD,
    CAUSE_PLAN,
    CAUSE_OTHER,
    CAUSES
  } cause_e;

  typedef enum int {
    CH_AR,
    CH_R,
    CH_AW,
    CH_W,
    CH_B,
    CHANNELS
  } channel_e;

  localparam string CauseName[CAUSES] = '{"line", "space", "load", "plan", "other"};
  localparam string ChannelName[CHANNELS] = '{"ar", "r", "aw", "w", "b"};
  localparam int CompRow = 7;

  bit enabled;
  bit trace;
  longint trace_busy;
  longint trace_line;
  longint trace_space;
  longint trace_r;
  longint trace_empty;
  longint window;
  longint busy;
  longint last_beat;
  longint idle[CAUSES];
  longint idle_at_beat[CAUSES];
  longint transfers[CHANNELS];
  longint write_capped;
  longint write_starved;
  longint read_capped;
  longint read_empty;
  longint read_blocked;
  longint read_waiting;
  bit seen_beat;
  logic active_q;

  logic active;
  logic beat_valid;
  logic [CHANNELS-1:0] handshake;
  logic compute_row;
  logic compute_load;
  logic inflight;

  // probes into the design
  assign active = !tb_top.dut.desc_bus.idle;
  assign beat_valid = tb_top.dut.beat.valid;
  assign compute_row = (int'(tb_top.dut.u_seq.u_compute.state) == CompRow);
  assign compute_load = tb_top.dut.u_seq.u_compute.load;
  assign inflight = (tb_top.dut.u_seq.u_compute.inflight != '0)
      || tb_top.dut.u_seq.u_compute.seg_valid;
  assign handshake[CH_AR] = tb_top.axi.arvalid && tb_top.axi.arready;
  assign handshake[CH_R] = tb_top.axi.rvalid && tb_top.axi.rready;
  assign handshake[CH_AW] = tb_top.axi.awvalid && tb_top.axi.awready;
  assign handshake[CH_W] = tb_top.axi.wvalid && tb_top.axi.wready;
  assign handshake[CH_B] = tb_top.axi.bvalid && tb_top.axi.bready;

  function automatic void clear();
    window = 0;
    busy = 0;
    last_beat = 0;
    seen_beat = 1'b0;
    write_capped = 0;
    write_starved = 0;
    read_capped = 0;
    read_empty = 0;
    read_blocked = 0;
    read_waiting = 0;
    for (int c = 0; c < CAUSES; c++) begin
      idle[c] = 0;
      idle_at_beat[c] = 0;
    end
    for (int c = 0; c < CHANNELS; c++) transfers[c] = 0;
  endfunction

  // a case is a perf case when its stimulus carries a utilization or gap check
  initial begin
    string path;
    string text;
    int file;
    enabled = 1'b0;
    trace = $test$plusargs("perf_trace");
    trace_busy = 0;
    trace_line = 0;
    trace_space = 0;
    trace_r = 0;
    trace_empty = 0;
    active_q = 1'b0;
    clear();
    if ($value$plusargs("stim=%s", path)) begin
      file = $fopen(path, "r");
      if (file != 0) begin
        while (!$feof(file)) begin
          void'($fgets(text, file));
          if (text.len() >= 7 && (text.substr(0, 7) == "util_min" || text.substr(0, 6) == "gap_max"))
          begin
            enabled = 1'b1;
          end
        end
        $fclose(file);
      end
    end
  end

  function automatic cause_e cause_of();
    if (compute_row && !compute_load) begin
      if (!tb_top.dut.u_seq.u_compute.ready_ok) return CAUSE_LINE;
      if (!tb_top.dut.u_seq.u_compute.weights_ok || !tb_top.dut.u_seq.u_compute.params_ok) begin
        return CAUSE_LOAD;
      end
      if (!tb_top.dut.u_seq.u_compute.space_ok) return CAUSE_SPACE;
    end
    if (inflight) return CAUSE_OTHER;
    if (!compute_row) return CAUSE_PLAN;
    return CAUSE_OTHER;
  endfunction

  task automatic report();
    $display("PERF mon_cycles %0d", window);
    $display("PERF mon_busy %0d", busy);
    for (int c = 0; c < CAUSES; c++) begin
      $display("PERF idle_%s %0d", CauseName[c], seen_beat ? idle_at_beat[c] : idle[c]);
    end
    $display("PERF idle_tail %0d", seen_beat ? window - last_beat : 0);
    for (int c = 0; c < CHANNELS; c++) begin
      $display("PERF axi_%s %.3f", ChannelName[c], real'(transfers[c]) / real'(window));
    end
    $display("PERF w_capped %.3f", real'(write_capped) / real'(window));
    $display("PERF w_starved %.3f", real'(write_starved) / real'(window));
    $display("PERF r_capped %.3f", real'(read_capped) / real'(window));
    $display("PERF r_empty %.3f", real'(read_empty) / real'(window));
    $display("PERF r_blocked %.3f", real'(read_blocked) / real'(window));
    $display("PERF r_waiting %.3f", real'(read_waiting) / real'(window));
  endtask

  // one report per busy period of the block, printed as it goes idle
  always @(posedge clk) begin
    active_q <= active;
    if (active) begin
      window = window + 1;
      if (beat_valid) begin
        busy = busy + 1;
        last_beat = window;
        seen_beat = 1'b1;
        for (int c = 0; c < CAUSES; c++) idle_at_beat[c] = idle[c];
      end else begin
        idle[cause_of()] = idle[cause_of()] + 1;
      end
      for (int c = 0; c < CHANNELS; c++) transfers[c] = transfers[c] + longint'(handshake[c]);
      if (tb_top.dut.u_dma.u_wr.u_resp.outstanding == gw_pkg::WR_OUTSTANDING) begin
        write_capped = write_capped + 1;
      end else if (!tb_top.axi.wvalid && !tb_top.dut.u_dma.u_wr.beat_valid) begin
        write_starved = write_starved + 1;
      end
      if (tb_top.dut.u_dma.u_rd.u_burst.outstanding == gw_pkg::RD_OUTSTANDING) begin
        read_capped = read_capped + 1;
      end else if (tb_top.dut.u_dma.u_rd.u_burst.outstanding == '0 && !tb_top.axi.arvalid) begin
        read_empty = read_empty + 1;
      end
      if (tb_top.axi.rvalid && !tb_top.axi.rready) begin
        read_blocked = read_blocked + 1;
      end else if (!tb_top.axi.rvalid && tb_top.dut.u_dma.u_rd.u_burst.outstanding != '0) begin
        read_waiting = read_waiting + 1;
      end
      if (trace) begin
        trace_busy = trace_busy + longint'(beat_valid);
        trace_line = trace_line + longint'(!beat_valid && cause_of() == CAUSE_LINE);
        trace_space = trace_space + longint'(!beat_valid && cause_of() == CAUSE_SPACE);
        trace_r = trace_r + longint'(handshake[CH_R]);
        trace_empty = trace_empty
            + longint'(tb_top.dut.u_dma.u_rd.u_burst.outstanding == '0 && !tb_top.axi.arvalid);
        if (window % 256 == 0) begin
          $display("TRACE %0d busy %0d line %0d space %0d r %0d r_empty %0d", window, trace_busy,
                   trace_line, trace_space, trace_r, trace_empty);
          trace_busy = 0;
          trace_line = 0;
          trace_space = 0;
          trace_r = 0;
          trace_empty = 0;
        end
      end
    end else if (active_q) begin
      if (enabled && seen_beat) report();
      clear();
    end
  end

endmodule
