package fl_mem_init_pkg;

  // Every line of memory starts with known data that depends only on its line
  // address (PA >> 6), so the model and the memory model agree without sharing state.
  function automatic bit [511:0] fl_mem_init_line(bit [47:0] line_addr);
    bit [511:0] line;
    bit [ 63:0] x;
    for (int w = 0; w < 8; w++) begin
      x = {16'(w), line_addr} ^ 64'h9E37_79B9_7F4A_7C15;
      x = x ^ (x >> 29);
      x = x * 64'hBF58_476D_1CE4_E5B9;
      x = x ^ (x >> 32);
      line[w*64+:64] = x;
    end
    return line;
  endfunction

endpackage
