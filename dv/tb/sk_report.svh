// ---------------------------------------------------------------------------
// sk_report.svh : pass and fail tally of one run
// ---------------------------------------------------------------------------
class sk_report;
  static int unsigned passed;
  static int unsigned failed;
  static int unsigned printed;
  static int unsigned print_limit = 60;

  static function void check(bit ok, string what);
    if (ok) passed++;
    else fail(what);
  endfunction

  static function void fail(string what);
    failed++;
    if (printed < print_limit) $display("[%0t] FAIL %s", $time, what);
    else if (printed == print_limit) $display("[%0t] FAIL further failures not printed", $time);
    printed++;
  endfunction

  static function void note(string what);
    $display("[%0t] %s", $time, what);
  endfunction
endclass
