// Message counting shared by every testbench class
class afl_log;

  static int unsigned error_count = 0;
  static int unsigned warning_count = 0;
  static bit verbose = 1'b0;

  static function void info(string tag, string message);
    $display("[%0t] %s: %s", $time, tag, message);
  endfunction

  static function void debug(string tag, string message);
    if (verbose) $display("[%0t] %s: %s", $time, tag, message);
  endfunction

  static function void warning(string tag, string message);
    warning_count++;
    $display("[%0t] WARNING %s: %s", $time, tag, message);
  endfunction

  static function void error(string tag, string message);
    error_count++;
    $error("%s: %s", tag, message);
  endfunction

  static function void check(bit condition, string tag, string message);
    if (!condition) error(tag, message);
  endfunction

endclass
