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
    csr_int_status_q,
    csr_int_wr,
    csr_pq_pop,
    csr_pq_valid,
    csr_part_ways,
    csr_ways_q,
    csr_part_pf_tokens,
    csr_pf_tokens_q
);
  `include "fl_params.vh"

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
  input logic [INT_W-1:0] csr_int_status_q;
  input logic csr_int_wr;
  input logic csr_pq_pop;
  input logic csr_pq_valid;
  input logic [PARTS*REG_W-1:0] csr_part_ways;
  input logic [PARTS*REG_W-1:0] csr_ways_q;
  input logic [PARTS*REG_W-1:0] csr_part_pf_tokens;
  input logic [PARTS*REG_W-1:0] csr_pf_tokens_q;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // access from the decode
  a_one_access :
  assert property (!(top_reg_wr && top_reg_rd));
  a_err_reads_zero :
  assert property (csr_reg_err |-> csr_reg_rdata == '0);
  a_pop_nonempty :
  assert property (csr_pq_pop |-> csr_pq_valid);
  a_port_copies :
  assert property (csr_part_ways == csr_ways_q && csr_part_pf_tokens == csr_pf_tokens_q);

  // pulses to maintenance and the lfsrs
  a_start_pulse :
  assert property (csr_mnt_start |=> !csr_mnt_start);
  a_start_idle :
  assert property (csr_mnt_start |-> mnt_done && !mnt_busy);
  a_start_from_write :
  assert property (csr_mnt_start |-> $past(top_reg_wr));
  a_load_from_write :
  assert property (csr_lfsr_load |-> $past(top_reg_wr));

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
    .csr_int_status_q(csr_int_status_q),
    .csr_int_wr(csr_int_wr),
    .csr_pq_pop(csr_pq_pop),
    .csr_pq_valid(csr_pq_valid),
    .csr_part_ways(csr_part_ways),
    .csr_ways_q(csr_ways_q),
    .csr_part_pf_tokens(csr_part_pf_tokens),
    .csr_pf_tokens_q(csr_pf_tokens_q)
);
