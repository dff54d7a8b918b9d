module tb_lib_ecc #(
    parameter integer DW = 64,
    parameter integer CW = 8,
    parameter integer WORDS = 200,
    parameter integer PAIR_WORDS = 4
) (
    output logic done,
    output int   errors
);

  logic [DW-1:0] enc_data;
  logic          enc_poison;
  logic [CW-1:0] enc_check;
  logic [DW-1:0] dec_data;
  logic [CW-1:0] dec_check;
  logic [DW-1:0] dec_data_out;
  logic          dec_err_ce;
  logic          dec_err_ue;

  fl_ecc_enc #(
      .DW(DW),
      .CW(CW)
  ) u_enc (
      .data  (enc_data),
      .poison(enc_poison),
      .check (enc_check)
  );

  fl_ecc_dec #(
      .DW(DW),
      .CW(CW)
  ) u_dec (
      .data    (dec_data),
      .check   (dec_check),
      .data_out(dec_data_out),
      .err_ce  (dec_err_ce),
      .err_ue  (dec_err_ue)
  );

  // correction from a syndrome formed here, which must agree with the full decoder
  logic [CW-1:0] fix_syndrome;
  logic [DW-1:0] fix_data_out;
  logic          fix_err_ce;
  logic          fix_err_ue;

  fl_ecc_fix #(
      .DW(DW),
      .CW(CW)
  ) u_fix (
      .data    (dec_data),
      .syndrome(fix_syndrome),
      .data_out(fix_data_out),
      .err_ce  (fix_err_ce),
      .err_ue  (fix_err_ue)
  );

  // reference hsiao matrix, columns ordered by weight then value
  logic [CW-1:0] ref_col[DW];

  function automatic void build_ref();
    int n = 0;
    for (int w = 3; w <= CW; w += 2) begin
      for (int v = 0; v < (1 << CW); v++) begin
        if ($countones(v) == w && n < DW) begin
          ref_col[n] = v[CW-1:0];
          n++;
        end
      end
    end
    if (n != DW) begin
      $error("ecc %0d/%0d: only %0d columns", DW, CW, n);
      errors++;
    end
  endfunction

  function automatic logic [CW-1:0] ref_check(logic [DW-1:0] d);
    logic [CW-1:0] c = '0;
    for (int j = 0; j < DW; j++) begin
      if (d[j]) c ^= ref_col[j];
    end
    return c;
  endfunction

  function automatic logic [DW-1:0] rand_word();
    logic [DW-1:0] d;
    for (int i = 0; i < DW; i += 32) d[i+:32] = $urandom();
    return d;
  endfunction

  task automatic encode(input logic [DW-1:0] d, input logic p, output logic [CW-1:0] c);
    enc_data   = d;
    enc_poison = p;
    #1;
    c = enc_check;
  endtask

  task automatic decode(input logic [DW-1:0] d, input logic [CW-1:0] c);
    dec_data  = d;
    dec_check = c;
    fix_syndrome = ref_check(d) ^ c;
    #1;
    if ({fix_data_out, fix_err_ce, fix_err_ue} !== {dec_data_out, dec_err_ce, dec_err_ue})
      fail($sformatf("syndrome %h: fix gives ce %b ue %b, decoder ce %b ue %b", fix_syndrome, fix_err_ce,
                     fix_err_ue, dec_err_ce, dec_err_ue));
  endtask

  // flip bit i of the codeword {check, data}
  task automatic flip(input int i, inout logic [DW-1:0] d, inout logic [CW-1:0] c);
    if (i < DW) d[i] = ~d[i];
    else c[i-DW] = ~c[i-DW];
  endtask

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) $error("ecc %0d/%0d: %s", DW, CW, what);
  endtask

  int min_r;
  logic [CW-1:0] poison_xor;

  initial begin
    logic [DW-1:0] d, dd;
    logic [CW-1:0] c, cp, cc;
    int singles, doubles, poisons;
    done = 0;
    errors = 0;
    singles = 0;
    doubles = 0;
    poisons = 0;

    // check width from the code bound
    min_r = 1;
    while ((1 << min_r) < DW + min_r + 1) min_r++;
    if (CW != min_r + 1) fail($sformatf("CW should be %0d", min_r + 1));
    build_ref();

    for (int n = 0; n < WORDS; n++) begin
      case (n)
        0: d = '0;
        1: d = '1;
        default: d = rand_word();
      endcase

      // encode against the reference
      encode(d, 1'b0, c);
      if (c !== ref_check(d))
        fail($sformatf("check %h for data %h, expected %h", c, d, ref_check(d)));

      // clean word
      decode(d, c);
      if (dec_err_ce !== 1'b0 || dec_err_ue !== 1'b0 || dec_data_out !== d)
        fail("clean word flagged or changed");

      // every single-bit error
      for (int i = 0; i < DW + CW; i++) begin
        dd = d;
        cc = c;
        flip(i, dd, cc);
        decode(dd, cc);
        singles++;
        if (dec_err_ce !== 1'b1 || dec_err_ue !== 1'b0)
          fail($sformatf("single flip %0d: ce %b ue %b", i, dec_err_ce, dec_err_ue));
        if (dec_data_out !== d) fail($sformatf("single flip %0d not corrected", i));
      end

      // double-bit errors: every pair on the first words, a sample on the rest
      if (n < PAIR_WORDS) begin
        for (int i = 0; i < DW + CW; i++) begin
          for (int k = i + 1; k < DW + CW; k++) begin
            dd = d;
            cc = c;
            flip(i, dd, cc);
            flip(k, dd, cc);
            decode(dd, cc);
            doubles++;
            if (dec_err_ue !== 1'b1 || dec_err_ce !== 1'b0)
              fail($sformatf("double flip %0d,%0d: ce %b ue %b", i, k, dec_err_ce, dec_err_ue));
          end
        end
      end else begin
        for (int s = 0; s < 64; s++) begin
          int i, k;
          i = $urandom_range(DW + CW - 1);
          do k = $urandom_range(DW + CW - 1); while (k == i);
          dd = d;
          cc = c;
          flip(i, dd, cc);
          flip(k, dd, cc);
          decode(dd, cc);
          doubles++;
          if (dec_err_ue !== 1'b1 || dec_err_ce !== 1'b0)
            fail($sformatf("double flip %0d,%0d: ce %b ue %b", i, k, dec_err_ce, dec_err_ue));
        end
      end

      // poison: fixed nonzero even-weight pattern, always uncorrectable
      encode(d, 1'b1, cp);
      if (n == 0) begin
        poison_xor = cp ^ c;
        if (poison_xor == '0 || $countones(poison_xor) % 2 != 0)
          fail($sformatf("poison pattern %b", poison_xor));
      end else if ((cp ^ c) !== poison_xor) begin
        fail("poison pattern depends on the data");
      end
      decode(d, cp);
      poisons++;
      if (dec_err_ue !== 1'b1 || dec_err_ce !== 1'b0)
        fail($sformatf("poisoned word: ce %b ue %b", dec_err_ce, dec_err_ue));
    end

    $display("ecc %0d/%0d: %0d words, %0d single, %0d double, %0d poisoned, %0d errors", DW, CW,
             WORDS, singles, doubles, poisons, errors);
    done = 1;
  end

endmodule
