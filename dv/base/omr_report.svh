// omr_report: message counts and the test's verdict. Every check of the environment goes
// through check() or error(); finish() prints one verdict line:
//   TEST PASSED: <n> checks
//   TEST FAILED: <reason>
// A test with no error fails all the same when no check ran (a test must assert something).
// Messages: +verbose=N prints info() of level N and below (default 1). Errors are all
// counted; the first +max_errors (default 30) are printed. An error never ends the run by
// itself; fatal() does (after printing its verdict), and so does the watchdog.
class omr_report;
  static int unsigned n_checks;
  static int unsigned n_errors;
  static int unsigned n_warnings;
  static string       first_error;
  static int          verbose_q    = -1;
  static int          max_errors_q = -1;
  static bit          done;

  static function int verbosity();
    if (verbose_q < 0) begin
      if (!$value$plusargs("verbose=%d", verbose_q)) verbose_q = 1;
    end
    return verbose_q;
  endfunction

  static function void info(string src, string msg, int level = 1);
    if (level <= verbosity()) $display("[%0t] %s: %s", $time, src, msg);
  endfunction

  static function void warning(string src, string msg);
    n_warnings++;
    $display("[%0t] WARNING %s: %s", $time, src, msg);
  endfunction

  static function void error(string src, string msg);
    if (max_errors_q < 0) begin
      if (!$value$plusargs("max_errors=%d", max_errors_q)) max_errors_q = 30;
    end
    n_errors++;
    if (first_error == "") first_error = $sformatf("%s: %s", src, msg);
    if (n_errors <= max_errors_q) $display("[%0t] ERROR %s: %s", $time, src, msg);
  endfunction

  // Counts one check; an unmet one is an error. Returns cond.
  static function bit check(bit cond, string src, string msg);
    n_checks++;
    if (!cond) error(src, msg);
    return cond;
  endfunction

  // A measured figure, printed as `MEASURE <name> <value> <unit>`.
  static function void measure(string name, real value, string unit);
    $display("MEASURE %s %0.1f %s", name, value, unit);
  endfunction

  // Prints the verdict and ends the simulation: $finish on a pass, $fatal on a fail.
  static function void finish(string why_not = "");
    if (done) return;
    done = 1'b1;
    $display("[%0t] report: %0d checks, %0d errors, %0d warnings", $time, n_checks, n_errors,
             n_warnings);
    if (why_not != "") begin
      $display("TEST FAILED: %s", why_not);
      $fatal(1, "%s", why_not);
    end else if (n_errors != 0) begin
      $display("TEST FAILED: %0d errors; first: %s", n_errors, first_error);
      $fatal(1, "%0d errors", n_errors);
    end else if (n_checks == 0) begin
      $display("TEST FAILED: no check ran");
      $fatal(1, "no check ran");
    end else begin
      $display("TEST PASSED: %0d checks", n_checks);
      $finish;
    end
  endfunction

  // Prints the error and the verdict, and stops.
  static function void fatal(string src, string msg);
    error(src, msg);
    finish($sformatf("%s: %s", src, msg));
  endfunction
endclass
