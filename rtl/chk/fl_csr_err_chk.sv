module fl_csr_err_chk (
    clk,
    rst_n,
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
    csr_ue_count_q
);
  localparam integer PQ_CNT_W = 4;

  input logic clk;
  input logic rst_n;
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

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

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
endmodule

bind fl_csr_err fl_csr_err_chk u_fl_csr_err_chk (
    .clk(clk),
    .rst_n(rst_n),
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
    .csr_ue_count_q(csr_ue_count_q)
);
