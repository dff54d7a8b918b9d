module fl_csr_chk #(
    parameter integer BUILD = 0
) (
    clk,
    rst_n,
    top_reg_wr,
    top_reg_rd,
    csr_reg_err,
    csr_reg_rdata,
    csr_mnt_start,
    csr_lfsr_load,
    mnt_busy,
    mnt_done,
    csr_stat_clear,
    wbb_perr_valid,
    csr_pq_count_q,
    csr_pq_ovf_q,
    csr_pq_full,
    csr_pq_pop,
    csr_err_valid_q,
    csr_valid_clear,
    csr_pick_valid,
    csr_ce_count_q,
    csr_ue_count_q,
    csr_int_status_q,
    csr_int_wr
);
  `include "fl_params.vh"

  localparam integer PQ_CNT_W = 4;
  localparam integer INT_W = 7;

  input logic clk;
  input logic rst_n;
  input logic top_reg_wr;
  input logic top_reg_rd;
  input logic csr_reg_err;
  input logic [REG_W-1:0] csr_reg_rdata;
  input logic csr_mnt_start;
  input logic csr_lfsr_load;
  input logic mnt_busy;
  input logic mnt_done;
  input logic csr_stat_clear;
  input logic wbb_perr_valid;
  input logic [PQ_CNT_W-1:0] csr_pq_count_q;
  input logic csr_pq_ovf_q;
  input logic csr_pq_full;
  input logic csr_pq_pop;
  input logic csr_err_valid_q;
  input logic csr_valid_clear;
  input logic csr_pick_valid;
  input logic [15:0] csr_ce_count_q;
  input logic [15:0] csr_ue_count_q;
  input logic [INT_W-1:0] csr_int_status_q;
  input logic csr_int_wr;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // access from the decode
  a_one_access :
  assert property (!(top_reg_wr && top_reg_rd));
  a_err_reads_zero :
  assert property (csr_reg_err |-> csr_reg_rdata == '0);

  // pulses to maintenance and the lfsrs
  a_start_pulse :
  assert property (csr_mnt_start |=> !csr_mnt_start);
  a_start_idle :
  assert property (csr_mnt_start |-> mnt_done && !mnt_busy);
  a_start_from_write :
  assert property (csr_mnt_start |-> $past(top_reg_wr));
  a_load_from_write :
  assert property (csr_lfsr_load |-> $past(top_reg_wr));

  // poisoned-address queue
  a_pq_bound :
  assert property (csr_pq_count_q <= 8);
  a_pq_count :
  assert property (csr_pq_count_q == $past(csr_pq_count_q) + $past(wbb_perr_valid && !csr_pq_full) - $past(csr_pq_pop));
  a_pq_pop_nonempty :
  assert property (csr_pq_pop |-> csr_pq_count_q != 0);
  a_pq_overflow :
  assert property ($rose(csr_pq_ovf_q) |-> $past(wbb_perr_valid && csr_pq_full));

  // error log and counts
  a_valid_clears_by_write :
  assert property ($fell(csr_err_valid_q) |-> $past(csr_valid_clear));
  a_valid_captures :
  assert property (csr_pick_valid |=> csr_err_valid_q);
  a_counts_monotonic :
  assert property (!$past(
      csr_stat_clear
  ) |-> csr_ce_count_q >= $past(
      csr_ce_count_q
  ) && csr_ue_count_q >= $past(
      csr_ue_count_q
  ));

  // interrupt status falls only by a write of ones
  a_int_w1c :
  assert property (($past(csr_int_status_q) & ~csr_int_status_q) != '0 |-> $past(csr_int_wr));
endmodule

bind fl_csr fl_csr_chk #(
    .BUILD(BUILD)
) u_fl_csr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .top_reg_wr(top_reg_wr),
    .top_reg_rd(top_reg_rd),
    .csr_reg_err(csr_reg_err),
    .csr_reg_rdata(csr_reg_rdata),
    .csr_mnt_start(csr_mnt_start),
    .csr_lfsr_load(csr_lfsr_load),
    .mnt_busy(mnt_busy),
    .mnt_done(mnt_done),
    .csr_stat_clear(csr_stat_clear),
    .wbb_perr_valid(wbb_perr_valid),
    .csr_pq_count_q(csr_pq_count_q),
    .csr_pq_ovf_q(csr_pq_ovf_q),
    .csr_pq_full(csr_pq_full),
    .csr_pq_pop(csr_pq_pop),
    .csr_err_valid_q(csr_err_valid_q),
    .csr_valid_clear(csr_valid_clear),
    .csr_pick_valid(csr_pick_valid),
    .csr_ce_count_q(csr_ce_count_q),
    .csr_ue_count_q(csr_ue_count_q),
    .csr_int_status_q(csr_int_status_q),
    .csr_int_wr(csr_int_wr)
);
