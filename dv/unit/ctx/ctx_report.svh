// ctx_report: the bench's error count and messages. Every check failure goes through fail(),
// which prints `TEST FAILED: <reason>` with the cycle (up to a print limit, then only counts).
// The test ends with pass() only when no check failed and a nonzero number of responses was
// checked.
class ctx_report;
  static int     n_errors   = 0;
  static int     max_print  = 40;
  static longint cycle      = 0;
  static int     n_checks   = 0;
  static int     stop_after = 400;
  static bit     stop_req   = 0;

  static function void fail(string reason);
    n_errors++;
    if (n_errors <= max_print) $display("TEST FAILED: cycle %0d: %s", cycle, reason);
    if (n_errors == max_print) $display("note: further failures are counted, not printed");
    if (n_errors >= stop_after) stop_req = 1;
  endfunction

  static function void info(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction

  static function void check(bit cond, string reason);
    n_checks++;
    if (!cond) fail(reason);
  endfunction
endclass
