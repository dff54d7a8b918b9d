`ifndef FL_BUILD
`define FL_BUILD 1
`endif

module tb_inject;
  parameter integer BUILD = `FL_BUILD;

  `include "fl_params.vh"

  localparam integer WORD_W = 64;
  localparam integer CHECK_W = 8;
  localparam integer CODE_W = WORD_W + CHECK_W;
  localparam integer TROW_BITS = WAYS * TCODE_W;
  localparam integer PROBED = (SLICES > 1) ? 2 : 1;
  localparam integer TAG_CASES = PROBED * PIPES * 2;
  localparam integer CASES = TAG_CASES + PROBED * BANKS;

  typedef logic [TROW_BITS-1:0] tag_row_t;
  typedef logic [ECC_LINE_W-1:0] dat_row_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   turn = -1;
  int   checks = 0;
  int   errors = 0;

  always #5 clk = ~clk;

  fl_top #(
      .BUILD(BUILD)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .psel(1'b0),
      .penable(1'b0),
      .pwrite(1'b0),
      .paddr(16'd0),
      .pwdata(32'd0),
      .pstrb(4'd0),
      .pprot(3'd0),
      .s_awvalid('0),
      .s_awid('0),
      .s_awaddr('0),
      .s_awlen('0),
      .s_awsize('0),
      .s_awburst('0),
      .s_awlock('0),
      .s_awuser('0),
      .s_wvalid('0),
      .s_wdata('0),
      .s_wstrb('0),
      .s_wlast('0),
      .s_bready('0),
      .s_arvalid('0),
      .s_arid('0),
      .s_araddr('0),
      .s_arlen('0),
      .s_arsize('0),
      .s_arburst('0),
      .s_arlock('0),
      .s_aruser('0),
      .s_rready('0),
      .m_awready('0),
      .m_wready('0),
      .m_bvalid('0),
      .m_bid('0),
      .m_bresp('0),
      .m_arready('0),
      .m_rvalid('0),
      .m_rid('0),
      .m_rdata('0),
      .m_rresp('0),
      .m_rlast('0)
  );

  // the design's own codes and set hash judge the flips
  logic [TENT_W-1:0] tag_data;
  logic [TCHK_W-1:0] tag_check;
  logic [TCODE_W-1:0] tag_code;
  logic [TENT_W-1:0] tag_fixed;
  logic tag_ce;
  logic tag_ue;
  logic [WORD_W-1:0] word_data;
  logic [CHECK_W-1:0] word_check;
  logic [CODE_W-1:0] word_code;
  logic [WORD_W-1:0] word_fixed;
  logic word_ce;
  logic word_ue;
  logic [LA_W-1:0] hash_addr;
  logic [SET_W-1:0] hash_set;

  fl_ecc_enc #(
      .DW(TENT_W),
      .CW(TCHK_W)
  ) u_tag_enc (
      .data  (tag_data),
      .poison(1'b0),
      .check (tag_check)
  );

  fl_ecc_dec #(
      .DW(TENT_W),
      .CW(TCHK_W)
  ) u_tag_dec (
      .data(tag_code[TENT_W-1:0]),
      .check(tag_code[TCODE_W-1:TENT_W]),
      .data_out(tag_fixed),
      .err_ce(tag_ce),
      .err_ue(tag_ue)
  );

  fl_ecc_enc #(
      .DW(WORD_W),
      .CW(CHECK_W)
  ) u_word_enc (
      .data  (word_data),
      .poison(1'b0),
      .check (word_check)
  );

  fl_ecc_dec #(
      .DW(WORD_W),
      .CW(CHECK_W)
  ) u_word_dec (
      .data(word_code[WORD_W-1:0]),
      .check(word_code[CODE_W-1:WORD_W]),
      .data_out(word_fixed),
      .err_ce(word_ce),
      .err_ue(word_ue)
  );

  fl_set_hash #(
      .BUILD(BUILD)
  ) u_hash (
      .line_addr(hash_addr),
      .set(hash_set)
  );

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endfunction

  function automatic logic [63:0] random64();
    return {$urandom, $urandom};
  endfunction

  task automatic encode_entry(input logic [TENT_W-1:0] payload, output logic [TCODE_W-1:0] code);
    tag_data = payload;
    #1;
    code = {tag_check, payload};
  endtask

  task automatic encode_line(output dat_row_t row);
    for (int w = 0; w < ECC_WORDS; w++) begin
      word_data = random64();
      #1;
      row[w*CODE_W+:CODE_W] = {word_check, word_data};
    end
  endtask

  // line address in the set, with the given tag
  task automatic line_in_set(input int set, input logic [TAG_W-1:0] tag,
                             output logic [LA_W-1:0] line);
    hash_addr = {tag, {SET_W{1'b0}}};
    #1;
    line = {tag, hash_set ^ SET_W'(set)};
    hash_addr = line;
    #1;
    check(hash_set == SET_W'(set), $sformatf(
          "line 0x%0h hashes to set %0d, not %0d", line, hash_set, set));
  endtask

  task automatic check_entry_flip(tag_row_t expected, tag_row_t found, int way, int bits,
                                  string what);
    tag_row_t diff = expected ^ found;
    check(!$isunknown(found), {what, ": row has unknown bits"});
    check($countones(diff) == bits, $sformatf(
          "%s: %0d bits flipped, expected %0d", what, $countones(diff), bits));
    check((diff & ~(tag_row_t'({TCODE_W{1'b1}}) << (way * TCODE_W))) == '0, {
          what, ": flip outside the way"});
    tag_code = found[way*TCODE_W+:TCODE_W];
    #1;
    if (bits == 1) begin
      check(tag_ce && !tag_ue && tag_fixed == expected[way*TCODE_W+:TENT_W], {
            what, ": not corrected as a single-bit error"});
    end else begin
      check(tag_ue, {what, ": not seen as uncorrectable"});
    end
  endtask

  task automatic check_word_flip(dat_row_t expected, dat_row_t found, int word, int bits,
                                 string what);
    dat_row_t diff = expected ^ found;
    check(!$isunknown(found), {what, ": row has unknown bits"});
    check($countones(diff) == bits, $sformatf(
          "%s: %0d bits flipped, expected %0d", what, $countones(diff), bits));
    check((diff & ~(dat_row_t'({CODE_W{1'b1}}) << (word * CODE_W))) == '0, {
          what, ": flip outside the word"});
    word_code = found[word*CODE_W+:CODE_W];
    #1;
    if (bits == 1) begin
      check(word_ce && !word_ue && word_fixed == expected[word*CODE_W+:WORD_W], {
            what, ": not corrected as a single-bit error"});
    end else begin
      check(word_ue, {what, ": not seen as uncorrectable"});
    end
  endtask

  // flips land on a falling edge
  task automatic settle();
    repeat (3) @(negedge clk);
    #1;
  endtask

  genvar t;
  genvar p;
  genvar k;
  genvar b;
  generate
    for (t = 0; t < PROBED; t = t + 1) begin : g_target
      localparam integer SLICE = (t == 0) ? 0 : SLICES - 1;

      // tag entries, and a flip behind a buffered tag write
      for (p = 0; p < PIPES; p = p + 1) begin : g_pipe
        for (k = 0; k < 2; k = k + 1) begin : g_tbank
          localparam integer ID = t * PIPES * 2 + p * 2 + k;

          initial begin : run
            tag_row_t expected;
            tag_row_t found;
            logic [TCODE_W-1:0] code;
            int row;
            int set;
            int way;
            int bits;
            wait (turn == ID);
            for (int n = 0; n < 6; n++) begin
              row = $urandom_range(TBANK_ROWS - 1);
              set = (row << 2) | (k << 1) | p;
              for (int w = 0; w < WAYS; w++) begin
                encode_entry(TENT_W'(random64()), code);
                expected[w*TCODE_W+:TCODE_W] = code;
              end
              way  = $urandom_range(WAYS - 1);
              bits = 1 + n % 2;
              @(negedge clk);
              u_dut.g_slice[SLICE].u_slice.g_pipe[p].u_tag.g_bank[k].u_ram.g_model.ram_mem[row] = expected;
              check(fl_tb_pkg::err_injector.tag_error(SLICE, set, way, bits), $sformatf(
                    "tag_error slice %0d set %0d refused", SLICE, set));
              settle();
              found = u_dut.g_slice[SLICE].u_slice.g_pipe[p].u_tag.g_bank[k].u_ram.g_model.ram_mem[row];
              check_entry_flip(expected, found, way, bits, $sformatf(
                               "tag slice %0d set %0d way %0d bits %0d", SLICE, set, way, bits));
            end

            for (int w = 0; w < WAYS; w++) begin
              encode_entry(TENT_W'(random64()), code);
              expected[w*TCODE_W+:TCODE_W] = code;
            end
            way = $urandom_range(WAYS - 1);
            @(negedge clk);
            u_dut.g_slice[SLICE].u_slice.g_pipe[p].u_tag.u_twb.twb_set_q[0]   = SET_W'(set);
            u_dut.g_slice[SLICE].u_slice.g_pipe[p].u_tag.u_twb.twb_data_q[0]  = expected;
            u_dut.g_slice[SLICE].u_slice.g_pipe[p].u_tag.u_twb.twb_age_q[0]   = '0;
            u_dut.g_slice[SLICE].u_slice.g_pipe[p].u_tag.u_twb.twb_valid_q[0] = 1'b1;
            check(fl_tb_pkg::err_injector.tag_error(SLICE, set, way, 1),
                  "tag_error behind a buffered write refused");
            settle();
            found = u_dut.g_slice[SLICE].u_slice.g_pipe[p].u_tag.g_bank[k].u_ram.g_model.ram_mem[row];
            check_entry_flip(expected, found, way, 1, $sformatf(
                             "tag slice %0d set %0d behind a buffered write", SLICE, set));

            check(!fl_tb_pkg::err_injector.tag_error(SLICE, SETS, 0, 1),
                  "tag_error took a set out of range");
            check(!fl_tb_pkg::err_injector.tag_error(SLICE, set, WAYS, 1),
                  "tag_error took a way out of range");
            turn++;
          end
        end
      end

      // data words found through the tags, lines not cached, and a flip behind a write-back
      for (b = 0; b < BANKS; b = b + 1) begin : g_dbank
        localparam integer ID = TAG_CASES + t * BANKS + b;

        initial begin : run
          tag_row_t tags;
          dat_row_t expected;
          dat_row_t found;
          dat_row_t other;
          logic [TCODE_W-1:0] code;
          logic [TENT_W-1:0] payload;
          logic [TAG_W-1:0] tag;
          logic [TAG_W-1:0] absent;
          logic [LA_W-1:0] line;
          logic [LA_W-1:0] line_absent;
          int trow;
          int set;
          int way;
          int spare;
          int word;
          int bits;
          int row;
          wait (turn == ID);
          for (int n = 0; n < 6; n++) begin
            trow = $urandom_range(TBANK_ROWS - 1);
            set = (trow << 2) | b;
            tag = TAG_W'(random64());
            absent = tag ^ 1'b1;
            line_in_set(set, tag, line);
            line_in_set(set, absent, line_absent);
            way   = $urandom_range(WAYS - 1);
            spare = (way + 1) % WAYS;

            // the line in one way, its neighbour invalid, the rest other tags
            for (int w = 0; w < WAYS; w++) begin
              payload = TENT_W'(random64());
              if (w == way) begin
                payload[TENT_W-1]  = 1'b1;
                payload[TAG_W-1:0] = tag;
              end else if (w == spare) begin
                payload[TENT_W-1]  = 1'b0;
                payload[TAG_W-1:0] = absent;
              end else begin
                while (payload[TAG_W-1:0] == tag || payload[TAG_W-1:0] == absent)
                payload = TENT_W'(random64());
              end
              encode_entry(payload, code);
              tags[w*TCODE_W+:TCODE_W] = code;
            end

            // a correctable error in the stored tag must not hide the line
            if (n >= 3) begin
              automatic int position = way * TCODE_W + int'($urandom_range(TCODE_W - 1));
              tags[position] = ~tags[position];
            end

            row = (trow << WAY_W) | way;
            encode_line(expected);
            encode_line(other);
            word = $urandom_range(ECC_WORDS - 1);
            bits = 1 + n % 2;
            @(negedge clk);
            u_dut.g_slice[SLICE].u_slice.g_pipe[b%2].u_tag.g_bank[b/2].u_ram.g_model.ram_mem[trow] = tags;
            u_dut.g_slice[SLICE].u_slice.u_dat.g_bank[b].u_bank.u_ram.g_model.ram_mem[row] = expected;
            u_dut.g_slice[SLICE].u_slice.u_dat.g_bank[b].u_bank.u_ram.g_model.ram_mem[(trow<<WAY_W)|spare] = other;
            check(fl_tb_pkg::err_injector.data_error(SLICE, 48'(line), word, bits), $sformatf(
                  "data_error slice %0d line 0x%0h refused", SLICE, line));
            check(!fl_tb_pkg::err_injector.data_error(SLICE, 48'(line_absent), word, bits),
                  $sformatf(
                  "data_error slice %0d took line 0x%0h that is not cached", SLICE, line_absent));
            check(!fl_tb_pkg::err_injector.data_error(SLICE, 48'(line), ECC_WORDS, bits),
                  "data_error took a word out of range");
            settle();
            found = u_dut.g_slice[SLICE].u_slice.u_dat.g_bank[b].u_bank.u_ram.g_model.ram_mem[row];
            check_word_flip(
                expected, found, word, bits, $sformatf(
                "data slice %0d set %0d way %0d word %0d bits %0d", SLICE, set, way, word, bits));
            check(
                u_dut.g_slice[SLICE].u_slice.u_dat.g_bank[b].u_bank.u_ram.g_model.ram_mem[(trow<<WAY_W)|spare] === other,
                "data_error changed the row of an invalid way");
          end

          // the write-back lands first, then the flip
          encode_line(expected);
          @(negedge clk);
          u_dut.g_slice[SLICE].u_slice.u_dat.g_bank[b].u_bank.wb_row_q = DROW_W'(row);
          for (int w = 0; w < ECC_WORDS; w++) begin
            u_dut.g_slice[SLICE].u_slice.u_dat.g_bank[b].u_bank.wb_data_q[w*WORD_W+:WORD_W] = expected[w*CODE_W+:WORD_W];
          end
          u_dut.g_slice[SLICE].u_slice.u_dat.g_bank[b].u_bank.wb_poison_q = '0;
          u_dut.g_slice[SLICE].u_slice.u_dat.g_bank[b].u_bank.wb_valid_q  = 1'b1;
          check(fl_tb_pkg::err_injector.data_error(SLICE, 48'(line), word, 1),
                "data_error behind a write-back refused");
          settle();
          found = u_dut.g_slice[SLICE].u_slice.u_dat.g_bank[b].u_bank.u_ram.g_model.ram_mem[row];
          check_word_flip(expected, found, word, 1, $sformatf(
                          "data slice %0d set %0d behind a write-back", SLICE, set));
          turn++;
        end
      end
    end
  endgenerate

  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // the tag arrays are cleared found reset
    repeat (RSTATE_ROWS + 64) @(posedge clk);
    check(fl_tb_pkg::err_injector != null, "no error injector is registered");
    if (fl_tb_pkg::err_injector == null) begin
      $display("TEST FAILED");
      $fatal(1, "TEST FAILED");
    end

    turn = 0;
    fork
      wait (turn == CASES);
      begin
        repeat (20000) @(posedge clk);
        check(0, "cases did not finish");
      end
    join_any
    disable fork;

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1, "TEST FAILED");
    end
    $finish;
  end
endmodule
