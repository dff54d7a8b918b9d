package fl_chk_pkg;
  int unsigned chk_errors;
  int unsigned chk_max_messages = 30;

  function automatic void fail(string msg);
    chk_errors++;
    if (chk_errors <= chk_max_messages) $error("%s", msg);
    else if (chk_errors == chk_max_messages + 1) $error("further checker failures not shown");
  endfunction
endpackage
