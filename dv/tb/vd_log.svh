// CHECK AND MESSAGE COUNTS
class vd_log;
  static int errors = 0;
  static int checks = 0;
  static int shown = 0;
  static int max_shown = 40;
  static bit verbose = 0;

  static function void error(string message);
    errors++;
    if (shown < max_shown) begin
      shown++;
      $error("%s", message);
    end
  endfunction

  static function void check(bit ok, string message);
    checks++;
    if (!ok) error(message);
  endfunction

  static function void check_eq(string name, longint got, longint expected);
    checks++;
    if (got != expected) error($sformatf("%s: got 0x%0h, expected 0x%0h", name, got, expected));
  endfunction

  static function void info(string message);
    $display("[%0t] %s", $time, message);
  endfunction

  static function void debug(string message);
    if (verbose) $display("[%0t] %s", $time, message);
  endfunction
endclass
