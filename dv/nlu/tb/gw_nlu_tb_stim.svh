typedef enum int {
  OTHER_HOLD_RECORDS,
  OTHER_ERRORS,
  OTHER_ERRORS_ABORT
} gw_nlu_tb_other_e;

// an errors line, whose STATUS and DESC can each name two values that go together
typedef struct {
  bit [31:0] status;
  bit [31:0] desc;
  bit either;
  bit [31:0] status_other;
  bit [31:0] desc_other;
  bit [31:0] address;
  bit any_burst;
} gw_nlu_tb_errors_t;

// the causes a record line allows, when it allows more than one
typedef struct {
  bit in_group;
  bit ok_allowed;
  bit [7:0] causes;
} gw_nlu_tb_open_t;

// a perf check: beat_cycles_max I F CH, beat_cycles I CH, gap_max I J N CH or gap_min I J N
typedef struct {
  int first;
  int second;
  real fraction;
  longint limit;
  bit on_write;
  bit unlimited;
} gw_nlu_tb_perf_check_t;

class gw_nlu_tb_expect;
  gw_nlu_tb_errors_t errors[$];
  gw_nlu_tb_open_t open_records[int];
  gw_nlu_tb_perf_check_t beat_checks[$];
  gw_nlu_tb_perf_check_t gap_max_checks[$];
  gw_nlu_tb_perf_check_t gap_min_checks[$];
endclass

class gw_nlu_tb_stim_reader extends gw_tb_stim_reader;
  gw_nlu_tb_expect expect_lines;

  function new(gw_nlu_tb_expect lines);
    expect_lines = lines;
  endfunction

  function bit channel(string token);
    if (token != "R" && token != "W") fail($sformatf("bad channel '%s'", token));
    return token == "W";
  endfunction

  // values joined by a slash, such as the causes 3/4
  function void split_slash(string token, ref string parts[$]);
    int start = 0;
    parts.delete();
    for (int i = 0; i <= token.len(); i++)
      if (i == token.len() || token[i] == "/") begin
        parts.push_back(token.substr(start, i - 1));
        start = i + 1;
      end
  endfunction

  function bit [7:0] cause_set(string token);
    string parts[$];
    bit [7:0] causes;
    split_slash(token, parts);
    foreach (parts[i]) begin
      longint cause = dec(parts[i]);
      if (!(cause inside {[1 : 7]})) fail($sformatf("bad cause '%s'", parts[i]));
      else causes[cause] = 1;
    end
    return causes;
  endfunction

  virtual function bit directive(ref string tokens[$], input gw_tb_plan plan, gw_tb_mem memory,
                                 gw_tb_scoreboard board);
    gw_nlu_tb_perf_check_t check;
    string parts[$];
    case (tokens[0])
      "record": begin
        gw_tb_record_t record;
        gw_nlu_tb_open_t open;
        split_slash(tokens.size() > 2 ? tokens[2] : "", parts);
        if (tokens.size() != 4 || parts.size() < 2) return 0;
        record.tag = 16'(hex(tokens[1]));
        record.cause = CauseAbortGroup;
        record.saturated = tokens[3] == "-" ? -1 : dec(tokens[3]);
        open.causes = cause_set(tokens[2]);
        expect_lines.open_records[board.records.size()] = open;
        board.records.push_back(record);
      end
      "record_abort": begin
        gw_tb_record_t record;
        gw_nlu_tb_open_t open;
        if (!(tokens.size() inside {3, 4}) || (tokens.size() == 4 && tokens[2] != "-"))
          fail("record_abort takes TAG SAT, or TAG - [CAUSES]");
        else begin
          record.tag = 16'(hex(tokens[1]));
          record.cause = CauseAbortGroup;
          record.saturated = tokens[2] == "-" ? -1 : dec(tokens[2]);
          open.in_group = 1;
          open.ok_allowed = tokens[2] != "-";
          if (tokens.size() == 4) open.causes = cause_set(tokens[3]);
          expect_lines.open_records[board.records.size()] = open;
          board.records.push_back(record);
        end
      end
      "push_expect": begin
        if (!(tokens.size() inside {3, 4}) || tokens[1] != "refused" ||
            (tokens.size() == 4 && tokens[3] != "keep"))
          fail("push_expect takes refused CODE [keep]");
        else begin
          plan.add_action(ACT_EXPECT_REFUSED, int'(dec(tokens[2])));
          plan.actions[$].index = tokens.size() == 4;
        end
      end
      "hold_records": begin
        if (tokens.size() != 1) fail("hold_records takes no argument");
        else plan.add_action(ACT_OTHER, OTHER_HOLD_RECORDS);
      end
      "errors": begin
        gw_nlu_tb_errors_t errors;
        string descs[$];
        split_slash(tokens.size() == 4 ? tokens[1] : "", parts);
        split_slash(tokens.size() == 4 ? tokens[2] : "", descs);
        if (tokens.size() != 4 || parts.size() != descs.size() || parts.size() > 2)
          fail("errors takes STATUS DESC ADDR, with two values of STATUS and DESC at most");
        else begin
          errors.status = hex(parts[0]);
          errors.desc = hex(descs[0]);
          errors.either = parts.size() == 2;
          if (errors.either) begin
            errors.status_other = hex(parts[1]);
            errors.desc_other = hex(descs[1]);
          end
          errors.any_burst = tokens[3] == "burst";
          if (!errors.any_burst) errors.address = hex(tokens[3]);
          plan.add_action(ACT_OTHER, OTHER_ERRORS);
          plan.actions[$].index = expect_lines.errors.size();
          expect_lines.errors.push_back(errors);
        end
      end
      "errors_abort": begin
        if (tokens.size() != 1) fail("errors_abort takes no argument");
        else plan.add_action(ACT_OTHER, OTHER_ERRORS_ABORT);
      end
      "beat_cycles_max": begin
        if (tokens.size() != 4) fail("beat_cycles_max takes I F CH");
        else begin
          check.first = int'(dec(tokens[1]));
          check.fraction = tokens[2].atoreal();
          check.on_write = channel(tokens[3]);
          expect_lines.beat_checks.push_back(check);
        end
      end
      "beat_cycles": begin
        if (tokens.size() != 3) fail("beat_cycles takes I CH");
        else begin
          check.first = int'(dec(tokens[1]));
          check.on_write = channel(tokens[2]);
          check.unlimited = 1;
          expect_lines.beat_checks.push_back(check);
        end
      end
      "gap_max": begin
        if (tokens.size() != 5) fail("gap_max takes I J N CH");
        else begin
          check.first = int'(dec(tokens[1]));
          check.second = int'(dec(tokens[2]));
          check.limit = dec(tokens[3]);
          check.on_write = channel(tokens[4]);
          expect_lines.gap_max_checks.push_back(check);
        end
      end
      "gap_min": begin
        if (tokens.size() != 4) fail("gap_min takes I J N");
        else begin
          check.first = int'(dec(tokens[1]));
          check.second = int'(dec(tokens[2]));
          check.limit = dec(tokens[3]);
          expect_lines.gap_min_checks.push_back(check);
        end
      end
      "util_min": fail("util_min is a directive of the engine alone");
      default: return 0;
    endcase
    return 1;
  endfunction
endclass
