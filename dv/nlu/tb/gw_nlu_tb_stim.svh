typedef enum int {
  OTHER_HOLD_RECORDS,
  OTHER_ERRORS,
  OTHER_ERRORS_ABORT
} gw_nlu_tb_other_e;

typedef struct {
  bit [31:0] status;
  bit [31:0] desc;
  bit [31:0] address;
  bit any_burst;
} gw_nlu_tb_errors_t;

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

  virtual function bit directive(ref string tokens[$], input gw_tb_plan plan, gw_tb_mem memory,
                                 gw_tb_scoreboard board);
    gw_nlu_tb_perf_check_t check;
    case (tokens[0])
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
        if (tokens.size() != 4) fail("errors takes STATUS DESC ADDR");
        else begin
          errors.status = hex(tokens[1]);
          errors.desc = hex(tokens[2]);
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
