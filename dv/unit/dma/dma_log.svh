// dma_log: the bench's checks, messages and verdict. Every check goes through check() or
// error(); an unmet check prints `TEST FAILED: cycle <c>: <reason>` (the first max_print) and
// is counted. finish() prints the transaction counts and one verdict: `TEST PASSED` only when
// no check failed, at least one check ran and at least one transaction was checked;
// otherwise `TEST FAILED: ...` and $fatal. After stop_after failures the test ends early.
class dma_log;
  static longint unsigned cycle;
  static longint unsigned n_checks;
  static longint unsigned n_errors;
  static int              max_print  = 40;
  static int              stop_after = 400;
  static int              verbose    = -1;
  static bit              done;

  static function int verbosity();
    if (verbose < 0) begin
      if (!$value$plusargs("verbose=%d", verbose)) verbose = 0;
    end
    return verbose;
  endfunction

  static function void info(string src, string msg, int level = 1);
    if (level <= verbosity()) $display("[cycle %0d] %s: %s", cycle, src, msg);
  endfunction

  static function void error(string src, string msg);
    n_errors++;
    if (n_errors <= 64'(max_print)) $display("TEST FAILED: cycle %0d: %s: %s", cycle, src, msg);
    if (n_errors == 64'(stop_after)) finish("too many check failures", "");
  endfunction

  // Counts one check; an unmet one is an error. Returns cond.
  static function bit check(bit cond, string src, string msg);
    n_checks++;
    if (!cond) error(src, msg);
    return cond;
  endfunction

  static function void measure(string name, real value, string unit);
    $display("MEASURE %s %0.2f %s", name, value, unit);
  endfunction

  // Prints the verdict and ends the simulation. why_not forces a failure; counts is the
  // transaction summary; n_txn is the number of transactions checked.
  static function void finish(string why_not, string counts, longint unsigned n_txn = 0);
    if (done) return;
    done = 1'b1;
    $display("[cycle %0d] summary: %0d checks, %0d failures; %s", cycle, n_checks, n_errors,
             counts);
    if (why_not != "") begin
      $display("TEST FAILED: %s", why_not);
      $fatal(1, "%s", why_not);
    end else if (n_errors != 0) begin
      $display("TEST FAILED: %0d check failures", n_errors);
      $fatal(1, "%0d check failures", n_errors);
    end else if (n_checks == 0 || n_txn == 0) begin
      $display("TEST FAILED: no transaction was checked");
      $fatal(1, "no transaction was checked");
    end else begin
      $display("TEST PASSED: %0d transactions, %0d checks", n_txn, n_checks);
      $finish;
    end
  endfunction
endclass
