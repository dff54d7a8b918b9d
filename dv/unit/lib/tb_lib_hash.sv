module tb_lib_hash #(
    parameter integer BUILD   = 0,
    parameter integer SAMPLES = 5000
) (
    output logic done,
    output int   errors
);

  `include "fl_params.vh"

  // sets per slice and slices from the cache sizes
  localparam int EXP_SETS = (BUILD == FL_FORMAL) ? 4 : (BUILD == FL_SMALL) ? (512 * 1024 / 64 / 8) : (2 * 1024 * 1024 / 64 / 16);
  localparam int EXP_SLICES = (BUILD == FL_FORMAL) ? 1 : (BUILD == FL_SMALL) ? 2 : 8;

  logic [PA_W-1:0] pa;
  logic [LA_W-1:0] la;
  logic [SET_W-1:0] set;
  logic [SLICE_W-1:0] slice;

  assign la = pa[PA_W-1:OFF_W];

  fl_set_hash #(
      .BUILD(BUILD)
  ) u_set (
      .line_addr(la),
      .set      (set)
  );

  fl_slice_hash #(
      .BUILD(BUILD)
  ) u_slice (
      .addr (pa),
      .slice(slice)
  );

  // bit k of the set takes every line-address bit whose distance from k is a multiple of SET_W
  function automatic logic [SET_W-1:0] ref_set(logic [PA_W-1:0] a);
    logic [SET_W-1:0] s = '0;
    for (int i = OFF_W; i < PA_W; i++) begin
      s[(i-OFF_W)%SET_W] ^= a[i];
    end
    return s;
  endfunction

  function automatic logic [SLICE_W-1:0] ref_slice(logic [PA_W-1:0] a);
    logic [SLICE_W-1:0] s = '0;
    if (EXP_SLICES == 1) return '0;
    for (int i = 12; i < PA_W; i++) begin
      s[(i-12)%SLICE_W] ^= a[i];
    end
    return s;
  endfunction

  task automatic check(input logic [PA_W-1:0] a);
    pa = a;
    #1;
    if (set !== ref_set(a)) begin
      errors++;
      if (errors <= 10)
        $error("build %0d: set of %h is %h, expected %h", BUILD, a, set, ref_set(a));
    end
    if (slice !== ref_slice(a)) begin
      errors++;
      if (errors <= 10)
        $error("build %0d: slice of %h is %h, expected %h", BUILD, a, slice, ref_slice(a));
    end
  endtask

  initial begin
    logic [PA_W-1:0] a;
    int ones[];
    done   = 0;
    errors = 0;

    if (SETS != EXP_SETS || SLICES != EXP_SLICES || (1 << SET_W) != SETS) begin
      errors++;
      $error("build %0d: geometry %0d sets, %0d slices", BUILD, SETS, SLICES);
    end

    // walking ones, then random
    check('0);
    for (int i = 0; i < PA_W; i++) check(PA_W'(1) << i);
    for (int n = 0; n < SAMPLES; n++) begin
      for (int i = 0; i < PA_W; i += 32) a[i+:32] = $urandom();
      check(a);
    end

    // every slice value reached
    ones = new[1 << SLICE_W];
    for (int n = 0; n < 1000; n++) begin
      for (int i = 0; i < PA_W; i += 32) a[i+:32] = $urandom();
      pa = a;
      #1;
      ones[slice]++;
    end
    for (int s = 0; s < EXP_SLICES; s++) begin
      if (ones[s] == 0) begin
        errors++;
        $error("build %0d: slice %0d never chosen", BUILD, s);
      end
    end

    $display("hash build %0d: %0d addresses, %0d errors", BUILD, SAMPLES + PA_W + 1, errors);
    done = 1;
  end

endmodule
