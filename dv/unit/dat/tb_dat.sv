`timescale 1ns / 1ps

module tb_dat;
  parameter integer BUILD = 1;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  localparam int CODE_W = 72;
  localparam int ROWS_USED = (DBANK_ROWS < 8) ? DBANK_ROWS : 8;
  localparam int WATCHDOG = 400000;
  localparam int CLEAN = 0;
  localparam int CE = 1;
  localparam int UE = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // dut ports
  logic [PIPES-1:0] tag_drd_valid;
  logic [PIPES*2-1:0] dat_drd_credit;
  logic [PIPES-1:0] tag_drd_bank;
  logic [PIPES*DROW_W-1:0] tag_drd_row;
  logic [PIPES*ROB_W-1:0] tag_drd_rob;
  logic [PIPES*LA_W-1:0] tag_drd_addr;
  logic [PIPES-1:0] tag_dop_valid;
  logic [PIPES*2-1:0] dat_dop_credit;
  logic [PIPES-1:0] tag_dop_bank;
  logic [PIPES*DROW_W-1:0] tag_dop_row;
  logic [PIPES-1:0] tag_dop_rd;
  logic [PIPES*WBB_W-1:0] wbb_credit_idx;
  logic [PIPES-1:0] tag_dop_wr;
  logic [PIPES*DATA_W-1:0] tag_dop_data;
  logic [PIPES*STRB_W-1:0] tag_dop_strb;
  logic [PIPES*LA_W-1:0] tag_dop_addr;
  logic [PIPES-1:0] tag_dop_fire;
  logic msh_fill_valid;
  logic dat_fill_ready;
  logic [1:0] msh_fill_bank;
  logic [DROW_W-1:0] msh_fill_row;
  logic [DATA_W-1:0] msh_fill_data;
  logic [ECC_WORDS-1:0] msh_fill_poison;
  logic dat_rret_valid;
  logic axs_dret_ready;
  logic [ROB_W-1:0] dat_rret_rob;
  logic [DATA_W-1:0] dat_rret_data;
  logic [1:0] dat_rret_resp;
  logic dat_vic_valid;
  logic [WBB_W-1:0] dat_vic_wbb;
  logic [DATA_W-1:0] dat_vic_data;
  logic [ECC_WORDS-1:0] dat_vic_poison;
  logic [REG_W-1:0] csr_scrub_cfg;
  logic dat_err_valid;
  logic [ERR_W-1:0] dat_err_code;
  logic [LA_W-1:0] dat_err_info;
  logic [WAY_W-1:0] dat_err_way;
  logic [2:0] dat_err_ce_cnt;
  logic [2:0] dat_err_ue_cnt;
  logic [PIPES-1:0] fire_en;

  fl_dat #(
      .BUILD(BUILD)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .tag_drd_valid(tag_drd_valid),
      .tag_drd_bank(tag_drd_bank),
      .tag_drd_row(tag_drd_row),
      .tag_drd_rob(tag_drd_rob),
      .tag_drd_addr(tag_drd_addr),
      .dat_drd_credit(dat_drd_credit),
      .tag_dop_valid(tag_dop_valid),
      .tag_dop_bank(tag_dop_bank),
      .tag_dop_row(tag_dop_row),
      .tag_dop_rd(tag_dop_rd),
      .tag_dop_wr(tag_dop_wr),
      .tag_dop_data(tag_dop_data),
      .tag_dop_strb(tag_dop_strb),
      .tag_dop_addr(tag_dop_addr),
      .tag_dop_fire(tag_dop_fire),
      .dat_dop_credit(dat_dop_credit),
      .wbb_credit_idx(wbb_credit_idx),
      .msh_fill_valid(msh_fill_valid),
      .dat_fill_ready(dat_fill_ready),
      .msh_fill_bank(msh_fill_bank),
      .msh_fill_row(msh_fill_row),
      .msh_fill_data(msh_fill_data),
      .msh_fill_poison(msh_fill_poison),
      .dat_rret_valid(dat_rret_valid),
      .axs_dret_ready(axs_dret_ready),
      .dat_rret_rob(dat_rret_rob),
      .dat_rret_data(dat_rret_data),
      .dat_rret_resp(dat_rret_resp),
      .dat_vic_valid(dat_vic_valid),
      .dat_vic_wbb(dat_vic_wbb),
      .dat_vic_data(dat_vic_data),
      .dat_vic_poison(dat_vic_poison),
      .csr_scrub_cfg(csr_scrub_cfg),
      .dat_err_valid(dat_err_valid),
      .dat_err_code(dat_err_code),
      .dat_err_info(dat_err_info),
      .dat_err_way(dat_err_way),
      .dat_err_ce_cnt(dat_err_ce_cnt),
      .dat_err_ue_cnt(dat_err_ue_cnt)
  );

  // reference array: data and per-word state (clean, one flip, uncorrectable)
  logic [DATA_W-1:0] ref_data[BANKS][DBANK_ROWS];
  int ref_state[BANKS][DBANK_ROWS][ECC_WORDS];

  // expectations
  logic rob_busy[ROBS];
  logic [DATA_W-1:0] exp_ret_data[ROBS];
  logic [ECC_WORDS-1:0] exp_ret_ue[ROBS];
  int exp_ret_cycle[ROBS];
  logic wbb_busy[WBBS];
  logic [DATA_W-1:0] exp_vic_data[WBBS];
  logic [ECC_WORDS-1:0] exp_vic_ue[WBBS];

  // slot credits as the tag pipe counts them, per pipe and bank select
  int dop_free[PIPES][2];
  int drd_free[PIPES][2];
  int n_pass;
  int n_fill_passed;
  int n_fill_behind;
  int n_pulse;

  int cycle;
  int errors;
  int n_ret;
  int n_vic;
  int n_inject;
  int n_ce_log;
  int n_ue_log;
  int n_ce_cnt;
  int n_ue_cnt;
  int n_merged;
  int max_latency;
  logic check_latency;
  logic [ERR_W-1:0] log_code[$];
  logic [LA_W-1:0] log_info[$];

  function automatic void fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  function automatic logic [ECC_WORDS-1:0] ue_mask(int b, int r);
    logic [ECC_WORDS-1:0] m;
    for (int w = 0; w < ECC_WORDS; w++) m[w] = (ref_state[b][r][w] == UE);
    return m;
  endfunction

  function automatic logic [DATA_W-1:0] word_mask(logic [ECC_WORDS-1:0] ue);
    logic [DATA_W-1:0] m;
    for (int w = 0; w < ECC_WORDS; w++) m[w*64+:64] = ue[w] ? 64'd0 : {64{1'b1}};
    return m;
  endfunction

  function automatic logic [LA_W-1:0] addr_of(int b, int r);
    return LA_W'((b << DROW_W) | r) | (LA_W'(1) << (LA_W - 1));
  endfunction

  // ram array access for error injection
  function automatic logic [ECC_LINE_W-1:0] ram_row(int b, int r);
    case (b)
      0: return dut.g_bank[0].u_bank.u_ram.g_model.ram_mem[r];
      1: return dut.g_bank[1].u_bank.u_ram.g_model.ram_mem[r];
      2: return dut.g_bank[2].u_bank.u_ram.g_model.ram_mem[r];
      default: return dut.g_bank[3].u_bank.u_ram.g_model.ram_mem[r];
    endcase
  endfunction

  function automatic void ram_flip(int b, int r, int bit_index);
    case (b)
      0:
      dut.g_bank[0].u_bank.u_ram.g_model.ram_mem[r][bit_index] = ~dut.g_bank[0].u_bank.u_ram.g_model.ram_mem[r][bit_index];
      1:
      dut.g_bank[1].u_bank.u_ram.g_model.ram_mem[r][bit_index] = ~dut.g_bank[1].u_bank.u_ram.g_model.ram_mem[r][bit_index];
      2:
      dut.g_bank[2].u_bank.u_ram.g_model.ram_mem[r][bit_index] = ~dut.g_bank[2].u_bank.u_ram.g_model.ram_mem[r][bit_index];
      default:
      dut.g_bank[3].u_bank.u_ram.g_model.ram_mem[r][bit_index] = ~dut.g_bank[3].u_bank.u_ram.g_model.ram_mem[r][bit_index];
    endcase
  endfunction

  // nothing in flight, queued or waiting to write the bank
  function automatic logic bank_idle(int b);
    case (b)
      0:
      return !(dut.g_bank[0].u_bank.lock_q || dut.g_bank[0].u_bank.wb_valid_q || dut.g_bank[0].u_bank.rcw_cnt_q != 0 || dut.g_bank[0].u_bank.s1_valid_q || dut.g_bank[0].u_bank.s2_valid_q || dut.g_bank[0].u_bank.dop_slot_valid_q != 0 || dut.g_bank[0].u_bank.drd_slot_valid_q != 0 || dut.g_bank[0].u_bank.u_queue.fill_count_q != 0 || dut.g_bank[0].u_bank.fill_valid);
      1:
      return !(dut.g_bank[1].u_bank.lock_q || dut.g_bank[1].u_bank.wb_valid_q || dut.g_bank[1].u_bank.rcw_cnt_q != 0 || dut.g_bank[1].u_bank.s1_valid_q || dut.g_bank[1].u_bank.s2_valid_q || dut.g_bank[1].u_bank.dop_slot_valid_q != 0 || dut.g_bank[1].u_bank.drd_slot_valid_q != 0 || dut.g_bank[1].u_bank.u_queue.fill_count_q != 0 || dut.g_bank[1].u_bank.fill_valid);
      2:
      return !(dut.g_bank[2].u_bank.lock_q || dut.g_bank[2].u_bank.wb_valid_q || dut.g_bank[2].u_bank.rcw_cnt_q != 0 || dut.g_bank[2].u_bank.s1_valid_q || dut.g_bank[2].u_bank.s2_valid_q || dut.g_bank[2].u_bank.dop_slot_valid_q != 0 || dut.g_bank[2].u_bank.drd_slot_valid_q != 0 || dut.g_bank[2].u_bank.u_queue.fill_count_q != 0 || dut.g_bank[2].u_bank.fill_valid);
      default:
      return !(dut.g_bank[3].u_bank.lock_q || dut.g_bank[3].u_bank.wb_valid_q || dut.g_bank[3].u_bank.rcw_cnt_q != 0 || dut.g_bank[3].u_bank.s1_valid_q || dut.g_bank[3].u_bank.s2_valid_q || dut.g_bank[3].u_bank.dop_slot_valid_q != 0 || dut.g_bank[3].u_bank.drd_slot_valid_q != 0 || dut.g_bank[3].u_bank.u_queue.fill_count_q != 0 || dut.g_bank[3].u_bank.fill_valid);
    endcase
  endfunction

  // open to a pipe read in this cycle: no lock, pending write or correction, nothing queued and no
  // fill waiting for it
  function automatic logic bank_free(int b);
    case (b)
      0:
      return !(dut.g_bank[0].u_bank.lock_q || dut.g_bank[0].u_bank.wb_valid_q || dut.g_bank[0].u_bank.rcw_cnt_q != 0 || dut.g_bank[0].u_bank.dop_slot_valid_q != 0 || dut.g_bank[0].u_bank.drd_slot_valid_q != 0 || dut.g_bank[0].u_bank.u_queue.fill_count_q != 0 || dut.g_bank[0].u_bank.fill_valid);
      1:
      return !(dut.g_bank[1].u_bank.lock_q || dut.g_bank[1].u_bank.wb_valid_q || dut.g_bank[1].u_bank.rcw_cnt_q != 0 || dut.g_bank[1].u_bank.dop_slot_valid_q != 0 || dut.g_bank[1].u_bank.drd_slot_valid_q != 0 || dut.g_bank[1].u_bank.u_queue.fill_count_q != 0 || dut.g_bank[1].u_bank.fill_valid);
      2:
      return !(dut.g_bank[2].u_bank.lock_q || dut.g_bank[2].u_bank.wb_valid_q || dut.g_bank[2].u_bank.rcw_cnt_q != 0 || dut.g_bank[2].u_bank.dop_slot_valid_q != 0 || dut.g_bank[2].u_bank.drd_slot_valid_q != 0 || dut.g_bank[2].u_bank.u_queue.fill_count_q != 0 || dut.g_bank[2].u_bank.fill_valid);
      default:
      return !(dut.g_bank[3].u_bank.lock_q || dut.g_bank[3].u_bank.wb_valid_q || dut.g_bank[3].u_bank.rcw_cnt_q != 0 || dut.g_bank[3].u_bank.dop_slot_valid_q != 0 || dut.g_bank[3].u_bank.drd_slot_valid_q != 0 || dut.g_bank[3].u_bank.u_queue.fill_count_q != 0 || dut.g_bank[3].u_bank.fill_valid);
    endcase
  endfunction

  function automatic logic reads_queued(int b);
    case (b)
      0: return dut.g_bank[0].u_bank.drd_slot_valid_q != 0;
      1: return dut.g_bank[1].u_bank.drd_slot_valid_q != 0;
      2: return dut.g_bank[2].u_bank.drd_slot_valid_q != 0;
      default: return dut.g_bank[3].u_bank.drd_slot_valid_q != 0;
    endcase
  endfunction

  // the array is read for a pipe read in this cycle
  function automatic logic array_read(int b);
    case (b)
      0: return dut.g_bank[0].u_bank.drd_go && dut.g_bank[0].u_bank.ram_en;
      1: return dut.g_bank[1].u_bank.drd_go && dut.g_bank[1].u_bank.ram_en;
      2: return dut.g_bank[2].u_bank.drd_go && dut.g_bank[2].u_bank.ram_en;
      default: return dut.g_bank[3].u_bank.drd_go && dut.g_bank[3].u_bank.ram_en;
    endcase
  endfunction

  // a read hit that arrives to empty queues goes into the array while a fill of the bank waits
  function automatic logic fill_passed(int b);
    case (b)
      0: return dut.g_bank[0].u_bank.drd_go && dut.g_bank[0].u_bank.drd_slot_valid_q == 0 && dut.g_bank[0].u_bank.fill_valid && !dut.g_bank[0].u_bank.fill_go;
      1: return dut.g_bank[1].u_bank.drd_go && dut.g_bank[1].u_bank.drd_slot_valid_q == 0 && dut.g_bank[1].u_bank.fill_valid && !dut.g_bank[1].u_bank.fill_go;
      2: return dut.g_bank[2].u_bank.drd_go && dut.g_bank[2].u_bank.drd_slot_valid_q == 0 && dut.g_bank[2].u_bank.fill_valid && !dut.g_bank[2].u_bank.fill_go;
      default: return dut.g_bank[3].u_bank.drd_go && dut.g_bank[3].u_bank.drd_slot_valid_q == 0 && dut.g_bank[3].u_bank.fill_valid && !dut.g_bank[3].u_bank.fill_go;
    endcase
  endfunction

  // a read hit goes into the array in its arrival cycle ahead of a fill of its bank taken in that
  // cycle behind the head of the fill buffer
  function automatic logic fill_behind(int b);
    case (b)
      0: return dut.g_bank[0].u_bank.drd_go && dut.g_bank[0].u_bank.drd_arrive && dut.g_bank[0].u_bank.fill_arrive && !dut.g_bank[0].u_bank.fill_valid;
      1: return dut.g_bank[1].u_bank.drd_go && dut.g_bank[1].u_bank.drd_arrive && dut.g_bank[1].u_bank.fill_arrive && !dut.g_bank[1].u_bank.fill_valid;
      2: return dut.g_bank[2].u_bank.drd_go && dut.g_bank[2].u_bank.drd_arrive && dut.g_bank[2].u_bank.fill_arrive && !dut.g_bank[2].u_bank.fill_valid;
      default: return dut.g_bank[3].u_bank.drd_go && dut.g_bank[3].u_bank.drd_arrive && dut.g_bank[3].u_bank.fill_arrive && !dut.g_bank[3].u_bank.fill_valid;
    endcase
  endfunction

  // flips bits of one word; one bit leaves it correctable, two make it uncorrectable
  function automatic void inject(int b, int r, int w, int flips);
    int first;
    int second;
    first = $urandom_range(CODE_W - 1);
    ram_flip(b, r, w * CODE_W + first);
    if (flips > 1) begin
      second = (first + 1 + $urandom_range(CODE_W - 2)) % CODE_W;
      ram_flip(b, r, w * CODE_W + second);
    end
    ref_state[b][r][w] = (flips > 1) ? UE : CE;
    n_inject++;
  endfunction

  // reference updates at acceptance
  function automatic void apply_write(int b, int r, logic [DATA_W-1:0] data,
                                      logic [STRB_W-1:0] strb);
    for (int i = 0; i < STRB_W; i++) if (strb[i]) ref_data[b][r][i*8+:8] = data[i*8+:8];
    for (int w = 0; w < ECC_WORDS; w++) begin
      if (&strb) ref_state[b][r][w] = CLEAN;
      else if (ref_state[b][r][w] == CE) ref_state[b][r][w] = CLEAN;
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      if (cycle > WATCHDOG) begin
        $display("TEST FAILED: watchdog");
        $fatal(1, "watchdog");
      end

      // fills
      if (msh_fill_valid && dat_fill_ready) begin
        ref_data[msh_fill_bank][msh_fill_row] = msh_fill_data;
        for (int w = 0; w < ECC_WORDS; w++)
        ref_state[msh_fill_bank][msh_fill_row][w] = msh_fill_poison[w] ? UE : CLEAN;
      end

      for (int p = 0; p < PIPES; p++) begin
        // stage-5 operations
        if (tag_dop_valid[p] && tag_dop_fire[p]) begin
          int b;
          int r;
          b = tag_dop_bank[p] * 2 + p;
          r = tag_dop_row[p*DROW_W+:DROW_W];
          if (tag_dop_rd[p]) begin
            int x;
            x = wbb_credit_idx[p*WBB_W+:WBB_W];
            exp_vic_ue[x] = ue_mask(b, r);
            exp_vic_data[x] = ref_data[b][r];
          end
          if (tag_dop_wr[p])
            apply_write(b, r, tag_dop_data[p*DATA_W+:DATA_W], tag_dop_strb[p*STRB_W+:STRB_W]);
        end
        // stage-4 reads
        if (tag_drd_valid[p]) begin
          int b;
          int r;
          int x;
          b = tag_drd_bank[p] * 2 + p;
          // a read that finds its bank free, and the other bank of its pipe with no read waiting,
          // is read from the array in the cycle it arrives
          if (bank_free(
                  b
              ) && !reads_queued(
                  b ^ 2
              ) && dut.ret_room[p] && !(msh_fill_valid && dat_fill_ready && msh_fill_bank == b) &&
                  !(tag_dop_valid[p] && tag_dop_fire[p] &&
                    tag_dop_bank[p] == tag_drd_bank[p])) begin
            n_pass++;
            if (!array_read(b)) fail($sformatf("read hit to idle bank %0d not issued at once", b));
          end
          r = tag_drd_row[p*DROW_W+:DROW_W];
          x = tag_drd_rob[p*ROB_W+:ROB_W];
          exp_ret_data[x] = ref_data[b][r];
          exp_ret_ue[x] = ue_mask(b, r);
          exp_ret_cycle[x] = cycle;
        end
      end

      for (int b = 0; b < BANKS; b++) if (fill_passed(b)) n_fill_passed++;
      for (int b = 0; b < BANKS; b++) if (fill_behind(b)) n_fill_behind++;

      // slot credits: a fire spends one, a pulse returns one
      for (int p = 0; p < PIPES; p++) begin
        for (int s = 0; s < 2; s++) begin
          dop_free[p][s] += dat_dop_credit[p*2+s];
          drd_free[p][s] += dat_drd_credit[p*2+s];
          n_pulse += dat_dop_credit[p*2+s] + dat_drd_credit[p*2+s];
          if (tag_dop_valid[p] && tag_dop_fire[p] && tag_dop_bank[p] == s) dop_free[p][s]--;
          if (tag_drd_valid[p] && tag_drd_bank[p] == s) drd_free[p][s]--;
          if (dop_free[p][s] < 0 || dop_free[p][s] > DOP_SLOTS)
            fail($sformatf("pipe %0d select %0d operation credits at %0d", p, s, dop_free[p][s]));
          if (drd_free[p][s] < 0 || drd_free[p][s] > DRD_SLOTS)
            fail($sformatf("pipe %0d select %0d read credits at %0d", p, s, drd_free[p][s]));
        end
      end

      // returns
      if (dat_rret_valid && axs_dret_ready) begin
        int x;
        logic [DATA_W-1:0] m;
        x = dat_rret_rob;
        m = word_mask(exp_ret_ue[x]);
        if (!rob_busy[x]) fail($sformatf("return for idle rob %0d", x));
        if (((dat_rret_data ^ exp_ret_data[x]) & m) != 0) fail($sformatf("return data rob %0d", x));
        if (dat_rret_resp != ((exp_ret_ue[x] != 0) ? RESP_SLVERR : RESP_OKAY))
          fail($sformatf("return resp rob %0d got %0d ue %b", x, dat_rret_resp, exp_ret_ue[x]));
        if (cycle - exp_ret_cycle[x] > max_latency) max_latency = cycle - exp_ret_cycle[x];
        if (check_latency && cycle - exp_ret_cycle[x] > 3)
          fail($sformatf("return latency %0d", cycle - exp_ret_cycle[x]));
        rob_busy[x] = 1'b0;
        n_ret++;
      end

      if (dat_vic_valid) begin
        int x;
        logic [DATA_W-1:0] m;
        x = dat_vic_wbb;
        m = word_mask(exp_vic_ue[x]);
        if (!wbb_busy[x]) fail($sformatf("victim for idle entry %0d", x));
        if (((dat_vic_data ^ exp_vic_data[x]) & m) != 0)
          fail($sformatf("victim data entry %0d", x));
        if (dat_vic_poison != exp_vic_ue[x])
          fail($sformatf("victim poison entry %0d got %b want %b", x, dat_vic_poison, exp_vic_ue[x]
               ));
        wbb_busy[x] = 1'b0;
        n_vic++;
      end

      if (dat_err_valid) begin
        log_code.push_back(dat_err_code);
        log_info.push_back(dat_err_info);
        if (dat_err_code == ERR_DATA_CE) n_ce_log++;
        else if (dat_err_code == ERR_DATA_UE) n_ue_log++;
        else fail($sformatf("unexpected error code %0d", dat_err_code));
        // the test addresses carry the row, whose low bits are the way
        if (dat_err_way != dat_err_info[WAY_W-1:0])
          fail($sformatf("error way %0d for line %h", dat_err_way, dat_err_info));
        if (dat_err_ce_cnt + dat_err_ue_cnt > 1) n_merged++;
      end
      n_ce_cnt += dat_err_ce_cnt;
      n_ue_cnt += dat_err_ue_cnt;
    end
  end

  // drivers
  // a slot is free when the count allows it or a pulse returns one in this cycle
  function automatic logic drd_slot(int p, int b_sel);
    return drd_free[p][b_sel] + dat_drd_credit[p*2+b_sel] > 0;
  endfunction

  function automatic logic dop_slot(int p, int b_sel);
    return dop_free[p][b_sel] + dat_dop_credit[p*2+b_sel] > 0;
  endfunction

  task automatic drd_send(int p, int b_sel, int r, output int rob);
    while (rob_busy.sum() with (int'(item)) == ROBS) @(negedge clk);
    do rob = $urandom_range(ROBS - 1); while (rob_busy[rob]);
    rob_busy[rob] = 1'b1;
    while (!(drd_slot(p, b_sel) && fire_en[p])) @(negedge clk);
    tag_drd_valid[p] <= 1'b1;
    tag_drd_bank[p] <= b_sel[0];
    tag_drd_row[p*DROW_W+:DROW_W] <= DROW_W'(r);
    tag_drd_rob[p*ROB_W+:ROB_W] <= ROB_W'(rob);
    tag_drd_addr[p*LA_W+:LA_W] <= addr_of(b_sel * 2 + p, r);
    @(negedge clk);
    tag_drd_valid[p] <= 1'b0;
  endtask

  task automatic dop_send(int p, int b_sel, int r, logic rd, logic wr, logic [DATA_W-1:0] data,
                          logic [STRB_W-1:0] strb, output int wbb);
    wbb = 0;
    if (rd) begin
      while (wbb_busy.sum() with (int'(item)) == WBBS) @(negedge clk);
      do wbb = $urandom_range(WBBS - 1); while (wbb_busy[wbb]);
      wbb_busy[wbb] = 1'b1;
    end
    tag_dop_valid[p] <= 1'b1;
    tag_dop_bank[p] <= b_sel[0];
    tag_dop_row[p*DROW_W+:DROW_W] <= DROW_W'(r);
    tag_dop_rd[p] <= rd;
    tag_dop_wr[p] <= wr;
    tag_dop_data[p*DATA_W+:DATA_W] <= data;
    tag_dop_strb[p*STRB_W+:STRB_W] <= strb;
    tag_dop_addr[p*LA_W+:LA_W] <= addr_of(b_sel * 2 + p, r);
    @(negedge clk);
    while (!(dop_slot(p, b_sel) && fire_en[p])) @(negedge clk);
    wbb_credit_idx[p*WBB_W+:WBB_W] <= WBB_W'(wbb);
    tag_dop_fire[p] <= 1'b1;
    @(negedge clk);
    tag_dop_fire[p] <= 1'b0;
    tag_dop_valid[p] <= 1'b0;
    wbb_credit_idx[p*WBB_W+:WBB_W] <= WBB_W'($urandom);
  endtask

  task automatic fill_send(int b, int r, logic [DATA_W-1:0] data, logic [ECC_WORDS-1:0] poison);
    msh_fill_valid <= 1'b1;
    msh_fill_bank <= 2'(b);
    msh_fill_row <= DROW_W'(r);
    msh_fill_data <= data;
    msh_fill_poison <= poison;
    do @(posedge clk); while (!dat_fill_ready);
    @(negedge clk);
    msh_fill_valid <= 1'b0;
  endtask

  function automatic logic [DATA_W-1:0] rand_line();
    logic [DATA_W-1:0] d;
    for (int i = 0; i < DATA_W / 32; i++) d[i*32+:32] = $urandom;
    return d;
  endfunction

  function automatic logic [STRB_W-1:0] rand_partial();
    logic [STRB_W-1:0] s;
    do s = {$urandom, $urandom}; while (&s);
    return s;
  endfunction

  task automatic drain();
    int idle;
    idle = 0;
    while (idle < 20) begin
      @(negedge clk);
      idle = (rob_busy.sum() with (int'(item)) == 0 && wbb_busy.sum() with (int'(item)) == 0) ? idle + 1 : 0;
    end
  endtask

  function automatic int count_log(logic [ERR_W-1:0] code, logic [LA_W-1:0] info);
    int n;
    n = 0;
    foreach (log_code[i]) if (log_code[i] == code && log_info[i] == info) n++;
    return n;
  endfunction

  // random traffic for one pipe
  task automatic pipe_traffic(int p, int ops);
    int tag;
    for (int i = 0; i < ops; i++) begin
      int kind = $urandom_range(9);
      int b_sel = $urandom_range(1);
      int r = $urandom_range(ROWS_USED - 1);
      if (kind < 5) begin
        drd_send(p, b_sel, r, tag);
      end else begin
        logic rd;
        logic wr;
        logic [STRB_W-1:0] strb;
        rd   = (kind == 5 || kind == 8 || kind == 9);
        wr   = (kind != 5);
        strb = (kind == 6 || kind == 8) ? {STRB_W{1'b1}} : rand_partial();
        dop_send(p, b_sel, r, rd, wr, rand_line(), strb, tag);
      end
      repeat ($urandom_range(2)) @(negedge clk);
    end
  endtask

  task automatic fill_traffic(int fills);
    for (int i = 0; i < fills; i++) begin
      logic [ECC_WORDS-1:0] poison;
      poison = ($urandom_range(19) == 0) ? ECC_WORDS'($urandom) : '0;
      fill_send($urandom_range(BANKS - 1), $urandom_range(ROWS_USED - 1), rand_line(), poison);
      repeat ($urandom_range(6)) @(negedge clk);
    end
  endtask

  task automatic inject_traffic(int count);
    for (int i = 0; i < count; i++) begin
      int b;
      int r;
      int w;
      repeat ($urandom_range(20, 60)) @(negedge clk);
      b = $urandom_range(BANKS - 1);
      r = $urandom_range(ROWS_USED - 1);
      w = $urandom_range(ECC_WORDS - 1);
      if (bank_idle(b) && ref_state[b][r][w] == CLEAN)
        inject(b, r, w, ($urandom_range(3) == 0) ? 2 : 1);
    end
  endtask

  task automatic stall_traffic(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      axs_dret_ready <= ($urandom_range(3) != 0);
      fire_en <= {$urandom_range(4) != 0, $urandom_range(4) != 0};
    end
    axs_dret_ready <= 1'b1;
    fire_en <= '1;
  endtask

  // Streams of read hits and stage-5 operations, each fired in every cycle in which its slot is
  // free. Cycles in which the testbench has no reorder or write-back entry to give are not counted.
  // A clean stream has no fills and no return stall and must find a free slot in every cycle.
  int stream_free;
  int stream_fired;
  int stream_cycles;

  task automatic drd_stream(int p, int cycles, logic clean, int b_fixed);
    for (int i = 0; i < cycles; i++) begin
      int b_sel;
      int r;
      int rob;
      b_sel = clean ? b_fixed : $urandom_range(1);
      r = $urandom_range(ROWS_USED - 1);
      if (rob_busy.sum() with (int'(item)) < ROBS) stream_cycles++;
      if (drd_slot(p, b_sel) && rob_busy.sum() with (int'(item)) < ROBS) begin
        do rob = $urandom_range(ROBS - 1); while (rob_busy[rob]);
        rob_busy[rob] = 1'b1;
        tag_drd_valid[p] <= 1'b1;
        tag_drd_bank[p] <= b_sel[0];
        tag_drd_row[p*DROW_W+:DROW_W] <= DROW_W'(r);
        tag_drd_rob[p*ROB_W+:ROB_W] <= ROB_W'(rob);
        tag_drd_addr[p*LA_W+:LA_W] <= addr_of(b_sel * 2 + p, r);
        stream_free++;
        stream_fired++;
      end else begin
        tag_drd_valid[p] <= 1'b0;
      end
      @(negedge clk);
    end
    tag_drd_valid[p] <= 1'b0;
  endtask

  task automatic dop_stream(int p, int cycles, logic clean, int b_fixed);
    for (int i = 0; i < cycles; i++) begin
      int b_sel;
      int r;
      int kind;
      int wbb;
      logic rd;
      logic wr;
      logic [STRB_W-1:0] strb;
      b_sel = clean ? b_fixed : $urandom_range(1);
      r = $urandom_range(ROWS_USED - 1);
      kind = clean ? 6 : $urandom_range(5, 10);
      rd = (kind == 5 || kind == 8 || kind == 9);
      wr = (kind != 5);
      strb = (kind == 6 || kind == 8) ? {STRB_W{1'b1}} : (kind == 10) ? '0 : rand_partial();
      wbb = $urandom_range(WBBS - 1);
      if (!(rd && wbb_busy[wbb])) stream_cycles++;
      if (dop_slot(p, b_sel) && !(rd && wbb_busy[wbb])) begin
        if (rd) wbb_busy[wbb] = 1'b1;
        tag_dop_valid[p] <= 1'b1;
        tag_dop_fire[p] <= 1'b1;
        tag_dop_bank[p] <= b_sel[0];
        tag_dop_row[p*DROW_W+:DROW_W] <= DROW_W'(r);
        tag_dop_rd[p] <= rd;
        tag_dop_wr[p] <= wr;
        tag_dop_data[p*DATA_W+:DATA_W] <= rand_line();
        tag_dop_strb[p*STRB_W+:STRB_W] <= strb;
        tag_dop_addr[p*LA_W+:LA_W] <= addr_of(b_sel * 2 + p, r);
        wbb_credit_idx[p*WBB_W+:WBB_W] <= WBB_W'(wbb);
        stream_free++;
        stream_fired++;
      end else begin
        // stage 5 may hold an operation without a slot
        tag_dop_valid[p] <= ($urandom_range(1) == 0);
        tag_dop_fire[p] <= 1'b0;
        wbb_credit_idx[p*WBB_W+:WBB_W] <= WBB_W'($urandom);
      end
      @(negedge clk);
    end
    tag_dop_valid[p] <= 1'b0;
    tag_dop_fire[p]  <= 1'b0;
  endtask

  task automatic check_credits_home();
    foreach (dop_free[i, j]) begin
      if (dop_free[i][j] != DOP_SLOTS)
        fail($sformatf(
             "pipe %0d select %0d kept %0d operation credits", i, j, DOP_SLOTS - dop_free[i][j]));
      if (drd_free[i][j] != DRD_SLOTS)
        fail($sformatf("pipe %0d select %0d kept %0d read credits", i, j, DRD_SLOTS - drd_free[i][j]
             ));
    end
  endtask

  initial begin
    int tag;
    int b;
    int r;
    logic [ECC_LINE_W-1:0] snapshot;
    logic [DATA_W-1:0] line;
    logic [STRB_W-1:0] strb;
    int seed;

    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    tag_drd_valid = '0;
    tag_dop_valid = '0;
    tag_drd_bank = '0;
    tag_drd_row = '0;
    tag_drd_rob = '0;
    tag_drd_addr = '0;
    tag_dop_bank = '0;
    tag_dop_row = '0;
    tag_dop_rd = '0;
    tag_dop_wr = '0;
    tag_dop_fire = '0;
    wbb_credit_idx = '0;
    tag_dop_data = '0;
    tag_dop_strb = '0;
    tag_dop_addr = '0;
    msh_fill_valid = 1'b0;
    msh_fill_bank = '0;
    msh_fill_row = '0;
    msh_fill_data = '0;
    msh_fill_poison = '0;
    axs_dret_ready = 1'b1;
    fire_en = '1;
    csr_scrub_cfg = '0;
    check_latency = 1'b0;
    foreach (rob_busy[i]) rob_busy[i] = 1'b0;
    foreach (dop_free[i, j]) dop_free[i][j] = DOP_SLOTS;
    foreach (drd_free[i, j]) drd_free[i][j] = DRD_SLOTS;
    foreach (wbb_busy[i]) wbb_busy[i] = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // every row written once so that scrub never reads an unwritten row
    for (b = 0; b < BANKS; b++) for (r = 0; r < DBANK_ROWS; r++) fill_send(b, r, rand_line(), '0);

    // hit latency with no backpressure
    check_latency = 1'b1;
    for (int i = 0; i < 20; i++) drd_send(i % 2, (i / 2) % 2, i % ROWS_USED, tag);
    drain();
    check_latency = 1'b0;
    if (max_latency > 3) fail($sformatf("read latency %0d", max_latency));

    // correctable error on a read hit: data corrected, logged, row written back
    b = 1;
    r = 2 % ROWS_USED;
    snapshot = ram_row(b, r);
    inject(b, r, 5, 1);
    drd_send(1, 0, r, tag);
    drain();
    if (ram_row(b, r) !== snapshot) fail("correctable error not written back");
    if (count_log(ERR_DATA_CE, addr_of(b, r)) != 1) fail("correctable error not logged once");
    ref_state[b][r][5] = CLEAN;

    // uncorrectable error on a read hit: slverr, logged, row left as it is
    b = 2;
    r = 1 % ROWS_USED;
    inject(b, r, 0, 2);
    snapshot = ram_row(b, r);
    drd_send(0, 1, r, tag);
    drain();
    if (ram_row(b, r) !== snapshot) fail("uncorrectable row was rewritten by a plain read");
    if (count_log(ERR_DATA_UE, addr_of(b, r)) != 1) fail("uncorrectable error not logged once");

    // double-bit error, partial write, victim read: the word stays poisoned
    b = 3;
    r = 3 % ROWS_USED;
    inject(b, r, 3, 2);
    strb = '0;
    strb[7:0] = 8'hff;
    strb[31:28] = 4'hf;
    dop_send(1, 1, r, 1'b0, 1'b1, rand_line(), strb, tag);
    drain();
    if (count_log(ERR_DATA_UE, addr_of(b, r)) != 1)
      fail("partial write over poison not logged once");
    dop_send(1, 1, r, 1'b1, 1'b0, '0, '0, tag);
    drain();
    if (count_log(ERR_DATA_UE, addr_of(b, r)) != 1 || count_log(ERR_DATA_CE, addr_of(b, r)) != 0)
      fail("poisoned victim read logged a data error");
    if (ref_state[b][r][3] != UE) fail("reference lost the poison");
    drd_send(1, 1, r, tag);
    drain();

    // partial write that covers the whole uncorrectable word keeps the poison
    strb = '0;
    strb[31:24] = 8'hff;
    dop_send(1, 1, r, 1'b1, 1'b1, rand_line(), strb, tag);
    dop_send(1, 1, r, 1'b1, 1'b0, '0, '0, tag);
    drain();

    // full write clears it, victim first
    dop_send(1, 1, r, 1'b1, 1'b1, rand_line(), {STRB_W{1'b1}}, tag);
    drd_send(1, 1, r, tag);
    drain();

    // fill with poisoned words
    fill_send(0, 4 % ROWS_USED, rand_line(), 8'b1000_0001);
    drd_send(0, 0, 4 % ROWS_USED, tag);
    dop_send(0, 0, 4 % ROWS_USED, 1'b1, 1'b0, '0, '0, tag);
    drain();

    // correctable error seen by a victim read and by a read-modify-write
    b = 0;
    r = 5 % ROWS_USED;
    snapshot = ram_row(b, r);
    inject(b, r, 7, 1);
    dop_send(0, 0, r, 1'b1, 1'b0, '0, '0, tag);
    drain();
    if (ram_row(b, r) !== snapshot) fail("victim read did not write back a correctable error");
    if (count_log(ERR_DATA_CE, addr_of(b, r)) != 1) fail("correctable victim read not logged once");
    inject(b, r, 6, 1);
    dop_send(0, 0, r, 1'b0, 1'b1, rand_line(), rand_partial(), tag);
    dop_send(0, 0, r, 1'b1, 1'b0, '0, '0, tag);
    drain();

    // A read hit that arrives in the cycle in which a fill of its bank is taken behind the head of
    // the fill buffer goes into the array at once when the fill is for another row, and waits
    // for the fill when it is for the read's row. The fill at the head waits for a bank locked by
    // a partial write.
    for (int same = 0; same < 2; same++) begin
      int behind0;
      int tag2;
      behind0 = n_fill_behind;
      r = 6 % ROWS_USED;
      dop_send(0, 1, 1, 1'b0, 1'b1, rand_line(), rand_partial(), tag2);
      fill_send(2, 1, rand_line(), '0);
      fork
        fill_send(0, same ? r : (r + 1) % ROWS_USED, rand_line(), '0);
        drd_send(0, 0, r, tag);
      join
      drain();
      if (same == 0 && n_fill_behind != behind0 + 1)
        fail("read hit did not go ahead of a fill of another row taken behind the fill buffer head");
      if (same == 1 && n_fill_behind != behind0) fail("read hit went ahead of a fill of its own row");
    end

    // random traffic from both pipes with fills, stalls and injected errors
    fork
      pipe_traffic(0, 3000);
      pipe_traffic(1, 3000);
      fill_traffic(600);
      inject_traffic(150);
      stall_traffic(12000);
    join
    drain();

    check_credits_home();

    // full rate: reads to one bank of one pipe, which is all that the return port takes, and full
    // writes to the other bank of each pipe, with no fills and no stall
    for (int sel = 0; sel < 2; sel++) begin
      stream_free   = 0;
      stream_fired  = 0;
      stream_cycles = 0;
      @(negedge clk);
      fork
        drd_stream(sel, 400, 1'b1, sel);
        dop_stream(0, 400, 1'b1, 1 - sel);
        dop_stream(1, 400, 1'b1, 1 - sel);
      join
      drain();
      if (stream_fired != stream_cycles)
        fail($sformatf(
             "clean stream fired %0d times in %0d slot cycles", stream_fired, stream_cycles));
      check_credits_home();
    end

    // streams of every kind under fills, return stalls and injected errors: every cycle with a free
    // slot carries a transfer
    stream_free   = 0;
    stream_fired  = 0;
    stream_cycles = 0;
    @(negedge clk);
    fork
      drd_stream(0, 6000, 1'b0, 0);
      drd_stream(1, 6000, 1'b0, 0);
      dop_stream(0, 6000, 1'b0, 0);
      dop_stream(1, 6000, 1'b0, 0);
      fill_traffic(800);
      inject_traffic(80);
      stall_traffic(6000);
    join
    drain();
    if (stream_fired != stream_free)
      fail($sformatf(
           "stream fired %0d times in %0d cycles with a free slot", stream_fired, stream_free));
    if (stream_free == stream_cycles) fail("streams never ran out of slots");
    if (stream_free < stream_cycles / 4)
      fail($sformatf("streams found a slot in %0d of %0d cycles", stream_free, stream_cycles));
    check_credits_home();
    $display("streams: %0d of %0d cycles with a free slot", stream_free, stream_cycles);

    // scrub, a write with no strobes: a clean row is left alone, a correctable row is corrected, an
    // uncorrectable row stays poisoned, each logged with its line and way
    begin
      int srow[3];
      int ce_before;
      int ue_before;
      logic [ECC_LINE_W-1:0] ssnap[3];
      log_code.delete();
      log_info.delete();
      for (int i = 0; i < 3; i++) begin
        srow[i] = (7 + 5 * i) % ROWS_USED;
        fill_send(2, srow[i], rand_line(), '0);
        ssnap[i] = ram_row(2, srow[i]);
      end
      inject(2, srow[1], 2, 1);
      inject(2, srow[2], 4, 2);
      ce_before = n_ce_cnt;
      ue_before = n_ue_cnt;
      for (int i = 0; i < 3; i++) dop_send(0, 1, srow[i], 1'b0, 1'b1, rand_line(), '0, tag);
      drain();
      repeat (5) @(negedge clk);
      if (dut.g_bank[2].u_bank.u_ram.g_model.ram_mem[srow[0]] !== ssnap[0])
        fail("scrub rewrote a clean row");
      if (count_log(
              ERR_DATA_CE, addr_of(2, srow[0])
          ) + count_log(
              ERR_DATA_UE, addr_of(2, srow[0])
          ) != 0)
        fail("scrub of a clean row logged an error");
      if (ram_row(2, srow[1]) !== ssnap[1]) fail("scrub did not correct its row");
      if (count_log(ERR_DATA_CE, addr_of(2, srow[1])) != 1)
        fail("scrub correction not logged once");
      if (count_log(ERR_DATA_UE, addr_of(2, srow[2])) != 1)
        fail("scrub uncorrectable not logged once");
      if (n_ce_cnt != ce_before + 1 || n_ue_cnt != ue_before + 1)
        fail($sformatf("scrub counted %0d/%0d events", n_ce_cnt - ce_before, n_ue_cnt - ue_before));
      drd_send(0, 1, srow[2], tag);
      drain();
      if (count_log(ERR_DATA_UE, addr_of(2, srow[2])) != 2) fail("scrubbed poison did not stay");
    end

    // error burst: back-to-back uncorrectable reads on two banks give more events than the log
    // takes per cycle, and every one of them is counted
    begin
      int ue_before;
      int merged_before;
      int reads;
      ue_before = n_ue_cnt;
      merged_before = n_merged;
      reads = 0;
      for (int i = 0; i < ROWS_USED; i++) begin
        if (ref_state[0][i][1] != UE) inject(0, i, 1, 2);
        if (ref_state[1][i][1] != UE) inject(1, i, 1, 2);
      end
      fork
        for (int i = 0; i < ROWS_USED; i++) begin
          drd_send(0, 0, i, tag);
          reads++;
        end
        for (int i = 0; i < ROWS_USED; i++) begin
          drd_send(1, 0, i, tag);
          reads++;
        end
      join
      drain();
      repeat (10) @(negedge clk);
      if (n_ue_cnt != ue_before + reads)
        fail($sformatf("%0d uncorrectable reads counted %0d", reads, n_ue_cnt - ue_before));
      if (n_merged == merged_before) fail("burst never merged two events into one log record");
    end

    // every used row read back
    for (b = 0; b < BANKS; b++) for (r = 0; r < ROWS_USED; r++) drd_send(b % 2, b / 2, r, tag);
    drain();

    if (n_ce_log == 0 || n_ue_log == 0) fail("no error logs seen");
    if (n_pass == 0) fail("no read hit met an idle bank");
    if (n_fill_passed == 0) fail("no read hit passed a waiting fill");
    if (n_fill_behind == 0) fail("no read hit went ahead of a fill taken behind the head of the fill buffer");
    check_credits_home();
    if (n_ce_cnt < n_ce_log || n_ue_cnt < n_ue_log) fail("fewer events counted than logged");
    $display(
        "returns %0d victims %0d injections %0d ce logs %0d ue logs %0d counted %0d/%0d merged %0d max latency %0d pass-through %0d fills passed %0d reads before a taken fill %0d credits %0d",
        n_ret, n_vic, n_inject, n_ce_log, n_ue_log, n_ce_cnt, n_ue_cnt, n_merged, max_latency,
        n_pass, n_fill_passed, n_fill_behind, n_pulse);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
