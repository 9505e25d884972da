package hl_check_pkg;

  int unsigned fail_count  = 0;
  int unsigned print_limit = 40;
  string       first_fail  = "";

  function automatic void fail(string msg);
    if (fail_count == 0) first_fail = msg;
    fail_count++;
    if (fail_count <= print_limit) $display("ERROR %0t %s", $time, msg);
    else if (fail_count == print_limit + 1) $display("ERROR further messages suppressed");
  endfunction

endpackage
