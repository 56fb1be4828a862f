class gw_tb_log;
  static int errors;
  static string first_error;
  static longint cycle;
  static int print_limit = 20;

  static function void error(string message);
    if (errors == 0) first_error = message;
    errors++;
    if (errors <= print_limit) $display("ERROR cycle %0d: %s", cycle, message);
    else if (errors == print_limit + 1) $display("ERROR further errors not printed");
  endfunction

  static function void info(string message);
    $display("INFO cycle %0d: %s", cycle, message);
  endfunction
endclass
