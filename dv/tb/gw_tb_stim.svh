typedef enum int {
  ACT_DESC,
  ACT_EXPECT_REFUSED,
  ACT_ABORT_AT,
  ACT_ABORT_IN_BURST,
  ACT_RESET_AT,
  ACT_WAIT_IDLE,
  ACT_OTHER
} gw_tb_action_e;

typedef struct {
  gw_tb_action_e kind;
  bit [31:0] words[12];
  int value;
  int index;
} gw_tb_action_t;

// an expected record that an abort can turn into ABORT or CANCELLED
localparam int CauseAbortGroup = -1;

typedef struct {
  bit [31:0] low;
  bit [31:0] high;
  bit on_read;
  bit on_write;
  bit [1:0] resp;
} gw_tb_error_range_t;

typedef struct {
  bit [15:0] tag;
  bit [31:0] address;
  bit [7:0] values[$];
} gw_tb_layer_bytes_t;

class gw_tb_plan;
  longint unsigned seed = 1;
  int rd_latency_min = 1;
  int rd_latency_max = 1;
  int wr_latency_min = 1;
  int wr_latency_max = 1;
  int stall = 0;
  longint timeout = 2_000_000;
  gw_tb_error_range_t error_ranges[$];
  gw_tb_action_t actions[$];
  gw_tb_layer_bytes_t outputs_if_ok[$];
  int descriptors;

  function void add_desc(bit [31:0] words[12]);
    gw_tb_action_t action;
    action.kind = ACT_DESC;
    action.words = words;
    action.index = descriptors++;
    actions.push_back(action);
  endfunction

  function void add_action(gw_tb_action_e kind, int value = 0);
    gw_tb_action_t action;
    action.kind = kind;
    action.value = value;
    actions.push_back(action);
  endfunction
endclass

class gw_tb_stim_reader;
  string path;
  int line_number;

  static function void split(string line, ref string tokens[$]);
    int start = -1;
    tokens.delete();
    for (int i = 0; i <= line.len(); i++) begin
      bit blank = i == line.len() || line[i] inside {" ", "\t", "\n", "\r"};
      if (blank && start >= 0) begin
        tokens.push_back(line.substr(start, i - 1));
        start = -1;
      end else if (!blank && start < 0) begin
        start = i;
      end
    end
  endfunction

  static function int hex_digit(byte c);
    if (c >= "0" && c <= "9") return c - "0";
    if (c >= "a" && c <= "f") return c - "a" + 10;
    if (c >= "A" && c <= "F") return c - "A" + 10;
    return -1;
  endfunction

  function void fail(string message);
    gw_tb_log::error($sformatf("%s:%0d: %s", path, line_number, message));
  endfunction

  function bit [31:0] hex(string token);
    bit [31:0] value;
    if (token.len() == 0 || token.len() > 8) fail($sformatf("bad hex number '%s'", token));
    foreach (token[i]) begin
      int digit = hex_digit(token[i]);
      if (digit < 0) fail($sformatf("bad hex number '%s'", token));
      value = (value << 4) | 32'(digit);
    end
    return value;
  endfunction

  function longint dec(string token);
    longint value;
    if (token.len() == 0) fail("missing number");
    foreach (token[i]) begin
      if (token[i] < "0" || token[i] > "9") fail($sformatf("bad decimal number '%s'", token));
      value = value * 10 + longint'(token[i] - "0");
    end
    return value;
  endfunction

  // bytes may be given as one run of hex digits or separated by blanks
  function void bytes_of(ref string tokens[$], ref bit [7:0] values[$]);
    int high = -1;
    values.delete();
    for (int t = 2; t < tokens.size(); t++) begin
      foreach (tokens[t][i]) begin
        int digit = hex_digit(tokens[t][i]);
        if (digit < 0) begin
          fail("bad byte string");
          return;
        end
        if (high < 0) high = digit;
        else begin
          values.push_back(8'(high * 16 + digit));
          high = -1;
        end
      end
    end
    if (high >= 0) fail("odd number of hex digits");
  endfunction

  // directives of another block's stimulus file, taken ahead of the engine's
  virtual function bit directive(ref string tokens[$], input gw_tb_plan plan, gw_tb_mem memory,
                                 gw_tb_scoreboard board);
    return 0;
  endfunction

  function bit read(string file_path, gw_tb_plan plan, gw_tb_mem memory,
                    gw_tb_scoreboard board);
    int fd;
    string line;
    string tokens[$];
    bit [7:0] values[$];
    path = file_path;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      gw_tb_log::error($sformatf("cannot open stimulus file %s", path));
      return 0;
    end
    while ($fgets(line, fd) > 0) begin
      line_number++;
      split(line, tokens);
      if (tokens.size() == 0 || tokens[0][0] == "#") continue;
      if (directive(tokens, plan, memory, board)) continue;
      case (tokens[0])
        "seed": begin
          if (tokens.size() != 2) fail("seed takes one number");
          else plan.seed = longint'(dec(tokens[1]));
        end
        "rd_latency": begin
          if (tokens.size() != 3) fail("rd_latency takes two numbers");
          else begin
            plan.rd_latency_min = int'(dec(tokens[1]));
            plan.rd_latency_max = int'(dec(tokens[2]));
          end
        end
        "wr_latency": begin
          if (tokens.size() != 3) fail("wr_latency takes two numbers");
          else begin
            plan.wr_latency_min = int'(dec(tokens[1]));
            plan.wr_latency_max = int'(dec(tokens[2]));
          end
        end
        "stall": begin
          if (tokens.size() != 2) fail("stall takes one number");
          else plan.stall = int'(dec(tokens[1]));
        end
        "timeout": begin
          if (tokens.size() != 2) fail("timeout takes one number");
          else plan.timeout = dec(tokens[1]);
        end
        "error": begin
          gw_tb_error_range_t range;
          if (tokens.size() != 5) fail("error takes LO HI KIND RESP");
          else begin
            range.low = hex(tokens[1]);
            range.high = hex(tokens[2]);
            range.on_read = tokens[3] == "read" || tokens[3] == "both";
            range.on_write = tokens[3] == "write" || tokens[3] == "both";
            if (!range.on_read && !range.on_write) fail($sformatf("bad kind '%s'", tokens[3]));
            if (tokens[4] == "slverr") range.resp = 2'b10;
            else if (tokens[4] == "decerr") range.resp = 2'b11;
            else fail($sformatf("bad response '%s'", tokens[4]));
            plan.error_ranges.push_back(range);
          end
        end
        "mem": begin
          bit [31:0] address;
          if (tokens.size() < 3) fail("mem takes ADDR BYTES");
          else begin
            address = hex(tokens[1]);
            bytes_of(tokens, values);
            foreach (values[i]) memory.write_byte(address + 32'(i), values[i]);
          end
        end
        "out": begin
          bit [31:0] address;
          if (tokens.size() < 3) fail("out takes ADDR BYTES");
          else begin
            address = hex(tokens[1]);
            bytes_of(tokens, values);
            foreach (values[i]) board.expect_byte(address + 32'(i), values[i]);
          end
        end
        "out_ok": begin
          gw_tb_layer_bytes_t layer_bytes;
          if (tokens.size() < 4) fail("out_ok takes TAG ADDR BYTES");
          else begin
            layer_bytes.tag = 16'(hex(tokens[1]));
            layer_bytes.address = hex(tokens[2]);
            tokens.delete(1);
            bytes_of(tokens, values);
            layer_bytes.values = values;
            plan.outputs_if_ok.push_back(layer_bytes);
          end
        end
        "may_write": begin
          if (tokens.size() != 3) fail("may_write takes LO HI");
          else board.allow(hex(tokens[1]), hex(tokens[2]));
        end
        "desc": begin
          bit [31:0] words[12];
          if (tokens.size() != 13) fail("desc takes twelve words");
          else begin
            for (int i = 0; i < 12; i++) words[i] = hex(tokens[i+1]);
            plan.add_desc(words);
          end
        end
        "push_expect": begin
          if (tokens.size() != 3 || tokens[1] != "refused") fail("push_expect takes refused CODE");
          else plan.add_action(ACT_EXPECT_REFUSED, int'(dec(tokens[2])));
        end
        "record": begin
          gw_tb_record_t record;
          if (tokens.size() != 4) fail("record takes TAG CAUSE SAT");
          else begin
            record.tag = 16'(hex(tokens[1]));
            record.cause = int'(dec(tokens[2]));
            record.saturated = tokens[3] == "-" ? -1 : dec(tokens[3]);
            board.records.push_back(record);
          end
        end
        "record_abort": begin
          gw_tb_record_t record;
          if (tokens.size() != 3) fail("record_abort takes TAG SAT");
          else begin
            record.tag = 16'(hex(tokens[1]));
            record.cause = CauseAbortGroup;
            record.saturated = dec(tokens[2]);
            board.records.push_back(record);
          end
        end
        "error_bursts": begin
          if (tokens.size() != 2) fail("error_bursts takes one number");
          else board.error_bursts_expected.push_back(int'(dec(tokens[1])));
        end
        "abort_at": begin
          if (tokens.size() != 2) fail("abort_at takes one number");
          else plan.add_action(ACT_ABORT_AT, int'(dec(tokens[1])));
        end
        "abort_in_burst": begin
          if (tokens.size() != 2) fail("abort_in_burst takes one number");
          else plan.add_action(ACT_ABORT_IN_BURST, int'(dec(tokens[1])));
        end
        "reset_at": begin
          if (tokens.size() != 2) fail("reset_at takes one number");
          else plan.add_action(ACT_RESET_AT, int'(dec(tokens[1])));
        end
        "wait_idle": begin
          if (tokens.size() != 1) fail("wait_idle takes no argument");
          else plan.add_action(ACT_WAIT_IDLE);
        end
        "util_min": begin
          gw_tb_perf_t check;
          if (tokens.size() != 3) fail("util_min takes I F");
          else begin
            check.first = int'(dec(tokens[1]));
            check.fraction = tokens[2].atoreal();
            board.util_checks.push_back(check);
          end
        end
        "gap_max": begin
          gw_tb_perf_t check;
          if (tokens.size() != 4) fail("gap_max takes I J N");
          else begin
            check.first = int'(dec(tokens[1]));
            check.second = int'(dec(tokens[2]));
            check.limit = dec(tokens[3]);
            board.gap_checks.push_back(check);
          end
        end
        default: fail($sformatf("unknown directive '%s'", tokens[0]));
      endcase
    end
    $fclose(fd);
    return gw_tb_log::errors == 0;
  endfunction
endclass
