module fl_msh_ans (
    clk,
    rst_n,
    ent_ans_rdy_q,
    view_noalloc,
    view_pf_alloc,
    view_addr,
    view_set,
    view_way,
    view_part,
    view_cnt,
    view_kind,
    view_resp,
    view_poison,
    buf_done_valid,
    buf_done_idx,
    buf_rd_busy,
    buf_ans_ren,
    buf_ans_raddr,
    buf_ans_rdata,
    buf_done_line,
    tgt_ren,
    tgt_raddr,
    tgt_rdata,
    ans_start,
    ans_pick,
    ans_written,
    ans_finish,
    ans_idx,
    msh_fill_valid,
    dat_fill_ready,
    msh_fill_bank,
    msh_fill_row,
    msh_fill_data,
    msh_fill_poison,
    msh_rret_valid,
    axs_mret_ready,
    msh_rret_rob,
    msh_rret_data,
    msh_rret_resp,
    msh_wdone_valid,
    msh_wdone_wdb,
    msh_wdone_resp,
    msh_fupd_valid,
    tag_fupd_ready,
    msh_fupd_set,
    msh_fupd_way,
    msh_fupd_addr,
    msh_err_valid,
    msh_err_code,
    msh_err_info,
    msh_rel_evt,
    msh_rel_pf,
    ans_part,
    ans_rel_hot
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  localparam integer TIDX_W = (ROB_W > WDB_W) ? ROB_W : WDB_W;
  localparam integer TGT_ENT_W = TIDX_W + 1;
  localparam integer TLIST_W = TARGETS * TGT_ENT_W;
  localparam integer TCNT_W = TGT_W + 1;
  localparam integer SLOTS = 1 << MSHR_W;

  input wire clk;
  input wire rst_n;

  // entries ready to answer and their fields
  input wire [MSHRS-1:0] ent_ans_rdy_q;
  input wire [SLOTS-1:0] view_noalloc;
  input wire [SLOTS-1:0] view_pf_alloc;
  input wire [SLOTS*LA_W-1:0] view_addr;
  input wire [SLOTS*SET_W-1:0] view_set;
  input wire [SLOTS*WAY_W-1:0] view_way;
  input wire [SLOTS*PART_W-1:0] view_part;
  input wire [SLOTS*TCNT_W-1:0] view_cnt;
  input wire [SLOTS*TARGETS-1:0] view_kind;
  input wire [SLOTS*2-1:0] view_resp;
  input wire [SLOTS*ECC_WORDS-1:0] view_poison;

  // merged line
  input wire buf_done_valid;
  input wire [MSHR_W-1:0] buf_done_idx;
  input wire buf_rd_busy;
  output wire buf_ans_ren;
  output wire [MSHR_W-1:0] buf_ans_raddr;
  input wire [DATA_W-1:0] buf_ans_rdata;
  input wire [DATA_W-1:0] buf_done_line;
  output wire tgt_ren;
  output wire [MSHR_W-1:0] tgt_raddr;
  input wire [PIPES*TLIST_W-1:0] tgt_rdata;

  // engine state for the entry table
  output wire ans_start;
  output wire [MSHR_W-1:0] ans_pick;
  output wire ans_written;
  output wire ans_finish;
  output wire [MSHR_W-1:0] ans_idx;

  // bank writes
  output wire msh_fill_valid;
  input wire dat_fill_ready;
  output wire [1:0] msh_fill_bank;
  output wire [DROW_W-1:0] msh_fill_row;
  output wire [DATA_W-1:0] msh_fill_data;
  output wire [ECC_WORDS-1:0] msh_fill_poison;

  // answers to the slave
  output wire msh_rret_valid;
  input wire axs_mret_ready;
  output wire [ROB_W-1:0] msh_rret_rob;
  output wire [DATA_W-1:0] msh_rret_data;
  output wire [1:0] msh_rret_resp;
  output wire msh_wdone_valid;
  output wire [WDB_W-1:0] msh_wdone_wdb;
  output wire [1:0] msh_wdone_resp;

  // fill-side updates per pipe
  output wire [PIPES-1:0] msh_fupd_valid;
  input wire [PIPES-1:0] tag_fupd_ready;
  output wire [SET_W-1:0] msh_fupd_set;
  output wire [WAY_W-1:0] msh_fupd_way;
  output wire [LA_W-1:0] msh_fupd_addr;

  // errors and release
  output wire msh_err_valid;
  output wire [ERR_W-1:0] msh_err_code;
  output wire [LA_W-1:0] msh_err_info;
  output reg msh_rel_evt;
  output reg msh_rel_pf;
  output wire [PART_W-1:0] ans_part;
  output reg [PARTS-1:0] ans_rel_hot;

  integer e;

  // answer engine: one filled entry at a time, targets in order, bank write alongside
  reg ans_act_q;
  reg [TARGETS-1:0] ans_kind_q;
  reg [TIDX_W-1:0] ans_cur_q;
  reg ans_rret_q;
  reg ans_wdone_q;
  reg ans_rret_out_q;
  reg ans_wdone_out_q;
  reg [MSHR_W-1:0] ans_idx_q;
  reg [DATA_W-1:0] ans_line_q;
  reg [TCNT_W-1:0] ans_k_q;
  reg [TCNT_W-1:0] ans_cnt_q;
  reg [TLIST_W-1:0] ans_tgt_q;
  reg ans_bw_q;
  reg [PIPES-1:0] ans_fu_q;
  reg ans_fu_taken_q;
  reg ans_err_evt_q;
  reg [1:0] ans_rresp_q;
  reg [1:0] ans_wresp_q;
  reg [ECC_WORDS-1:0] ans_poison_q;
  reg [LA_W-1:0] ans_addr_q;
  reg [SET_W-1:0] ans_set_q;
  reg [WAY_W-1:0] ans_way_q;
  reg [PART_W-1:0] ans_part_q;
  reg ans_pf_q;

  // Next entry, picked a cycle ahead with its fields, its target row and its line, so that a
  // start copies flops into flops and every answer output leaves a register. The line comes
  // from the merge stage when the pick takes a fill that finishes merging, and otherwise from a
  // read of the merge buffer issued with the pick or, when merges hold the port, in a later cycle.
  reg ans_next_valid_q;
  reg [MSHR_W-1:0] ans_next_idx_q;
  reg [MSHRS-1:0] ans_next_hot_q;
  reg [TCNT_W-1:0] ans_next_cnt_q;
  reg [TARGETS-1:0] ans_next_kind_q;
  reg ans_next_noalloc_q;
  reg [1:0] ans_next_resp_q;
  reg [ECC_WORDS-1:0] ans_next_poison_q;
  reg [LA_W-1:0] ans_next_addr_q;
  reg [SET_W-1:0] ans_next_set_q;
  reg [WAY_W-1:0] ans_next_way_q;
  reg [PART_W-1:0] ans_next_part_q;
  reg ans_next_pf_q;
  reg ans_next_has_q;
  reg ans_next_rd_q;
  reg ans_next_row_q;
  reg [DATA_W-1:0] ans_next_line_q;
  reg [TLIST_W-1:0] ans_next_tgt_q;

  reg [MSHRS-1:0] ans_above;

  always @(*) begin
    for (e = 0; e < MSHRS; e = e + 1) begin
      ans_above[e] = e[MSHR_W-1:0] > ans_next_idx_q;
    end
  end

  // round robin from the last picked entry
  wire [MSHRS-1:0] ans_ready = ent_ans_rdy_q & ~({MSHRS{ans_next_valid_q}} & ans_next_hot_q);
  wire [MSHRS-1:0] ans_first_hot;
  wire [MSHRS-1:0] ans_next_hot;
  wire [MSHR_W-1:0] ans_first_idx;
  wire [MSHR_W-1:0] ans_next_idx;
  wire ans_any;
  wire ans_next_any;

  fl_msh_pick #(
      .WIDTH  (MSHRS),
      .IDX_W  (MSHR_W),
      .HIGHEST(0)
  ) u_first (
      .pick_req(ans_ready),
      .pick_hot(ans_first_hot),
      .pick_idx(ans_first_idx),
      .pick_any(ans_any)
  );

  fl_msh_pick #(
      .WIDTH  (MSHRS),
      .IDX_W  (MSHR_W),
      .HIGHEST(0)
  ) u_next (
      .pick_req(ans_ready & ans_above),
      .pick_hot(ans_next_hot),
      .pick_idx(ans_next_idx),
      .pick_any(ans_next_any)
  );

  // with no other entry ready, a fill that finishes merging is taken in the cycle its
  // answer-ready bit is set, so the pick costs no cycle on the miss
  reg [MSHRS-1:0] ans_done_hot;

  always @(*) begin
    for (e = 0; e < MSHRS; e = e + 1) begin
      ans_done_hot[e] = buf_done_idx == e[MSHR_W-1:0];
    end
  end

  wire ans_take_done = ~ans_any & buf_done_valid;
  wire [MSHR_W-1:0] ans_take_idx = ans_next_any ? ans_next_idx : ans_any ? ans_first_idx : buf_done_idx;
  wire [MSHRS-1:0] ans_take_hot = ans_next_any ? ans_next_hot : ans_any ? ans_first_hot : ans_done_hot;
  wire ans_take_valid = ans_any | buf_done_valid;

  // the line is in hand when it was kept, or when the read of the last cycle returns it now
  wire ans_line_now = ans_next_has_q | ans_next_rd_q;

  assign ans_pick = ans_next_idx_q;

  wire [TCNT_W-1:0] ans_k_up = ans_k_q + 1'b1;
  wire ans_tgt_left = ans_k_q != ans_cnt_q;
  wire ans_adv = ans_wdone_q | (ans_rret_q & axs_mret_ready);
  wire ans_tgts_done = ~ans_tgt_left | (ans_adv & (ans_k_up == ans_cnt_q));
  wire ans_fupd_ready = |(ans_fu_q & tag_fupd_ready);
  wire ans_fu_wait = |ans_fu_q;
  wire ans_bw_done = ~ans_bw_q | dat_fill_ready;

  // an accepted fill-side update finishes the entry in the next cycle, so the pipe's ready only
  // reaches two flops here
  assign ans_finish = ans_act_q & ans_tgts_done & ans_bw_done & ~ans_fu_wait;
  assign ans_start = ans_next_valid_q & ans_line_now & (~ans_act_q | ans_finish);
  assign ans_written = ans_act_q & ((ans_bw_q & dat_fill_ready) | ans_fu_taken_q);

  wire ans_take_load = ~ans_next_valid_q | ans_start;
  wire ans_load_new = ans_take_load & ans_take_valid;

  // merge buffer read: the new pick's line, or a retry for the kept entry while it has none
  wire ans_rd_want = ans_take_load ? (ans_take_valid & ~ans_take_done) : (ans_next_valid_q & ~ans_line_now);
  wire ans_rd_go = ans_rd_want & ~buf_rd_busy;

  assign buf_ans_ren   = ans_rd_go;
  assign buf_ans_raddr = ans_take_load ? ans_take_idx : ans_next_idx_q;

  // target rows are read with every pick and kept once they arrive
  wire [TLIST_W-1:0] ans_row_rdata = tgt_rdata[ans_next_set_q[0]*TLIST_W+:TLIST_W];
  wire [TLIST_W-1:0] ans_next_tgt = ans_next_row_q ? ans_row_rdata : ans_next_tgt_q;
  wire [DATA_W-1:0] ans_next_line = ans_next_has_q ? ans_next_line_q : buf_ans_rdata;

  assign tgt_ren   = ans_load_new;
  assign tgt_raddr = ans_take_idx;

  // next answer valids, from the target kinds at the next position
  wire ans_act_next = ans_start | (ans_act_q & ~ans_finish);
  wire [TCNT_W-1:0] ans_k_next = ans_start ? {TCNT_W{1'b0}} : ans_adv ? ans_k_up : ans_k_q;
  wire [TCNT_W-1:0] ans_cnt_next = ans_start ? ans_next_cnt_q : ans_cnt_q;
  wire [TARGETS-1:0] ans_kind_next = ans_start ? ans_next_kind_q : ans_kind_q;
  wire ans_left_next = ans_act_next & (ans_k_next != ans_cnt_next);
  wire ans_write_next = ans_kind_next[ans_k_next[TGT_W-1:0]];

  // fields of the pick, selected by its one-hot form
  reg [TCNT_W-1:0] take_cnt;
  reg [TARGETS-1:0] take_kind;
  reg take_noalloc;
  reg [1:0] take_resp;
  reg [ECC_WORDS-1:0] take_poison;
  reg [LA_W-1:0] take_addr;
  reg [SET_W-1:0] take_set;
  reg [WAY_W-1:0] take_way;
  reg [PART_W-1:0] take_part;
  reg take_pf;

  always @(*) begin
    take_cnt = {TCNT_W{1'b0}};
    take_kind = {TARGETS{1'b0}};
    take_noalloc = 1'b0;
    take_resp = 2'b00;
    take_poison = {ECC_WORDS{1'b0}};
    take_addr = {LA_W{1'b0}};
    take_set = {SET_W{1'b0}};
    take_way = {WAY_W{1'b0}};
    take_part = {PART_W{1'b0}};
    take_pf = 1'b0;
    for (e = 0; e < MSHRS; e = e + 1) begin
      take_cnt = take_cnt | ({TCNT_W{ans_take_hot[e]}} & view_cnt[e*TCNT_W+:TCNT_W]);
      take_kind = take_kind | ({TARGETS{ans_take_hot[e]}} & view_kind[e*TARGETS+:TARGETS]);
      take_noalloc = take_noalloc | (ans_take_hot[e] & view_noalloc[e]);
      take_resp = take_resp | ({2{ans_take_hot[e]}} & view_resp[e*2+:2]);
      take_poison = take_poison | ({ECC_WORDS{ans_take_hot[e]}} & view_poison[e*ECC_WORDS+:ECC_WORDS]);
      take_addr = take_addr | ({LA_W{ans_take_hot[e]}} & view_addr[e*LA_W+:LA_W]);
      take_set = take_set | ({SET_W{ans_take_hot[e]}} & view_set[e*SET_W+:SET_W]);
      take_way = take_way | ({WAY_W{ans_take_hot[e]}} & view_way[e*WAY_W+:WAY_W]);
      take_part = take_part | ({PART_W{ans_take_hot[e]}} & view_part[e*PART_W+:PART_W]);
      take_pf = take_pf | (ans_take_hot[e] & view_pf_alloc[e]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ans_next_valid_q <= 1'b0;
      ans_next_idx_q <= {MSHR_W{1'b0}};
      ans_next_hot_q <= {MSHRS{1'b0}};
      ans_next_has_q <= 1'b0;
      ans_next_rd_q <= 1'b0;
      ans_next_row_q <= 1'b0;
    end else begin
      ans_next_row_q <= ans_load_new;
      ans_next_rd_q <= ans_rd_go;
      if (ans_take_load) begin
        ans_next_valid_q <= ans_take_valid;
        ans_next_has_q <= ans_take_valid & ans_take_done;
        if (ans_take_valid) begin
          ans_next_idx_q <= ans_take_idx;
          ans_next_hot_q <= ans_take_hot;
        end
      end else if (ans_next_rd_q) begin
        ans_next_has_q <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (ans_load_new) begin
      ans_next_cnt_q <= take_cnt;
      ans_next_kind_q <= take_kind;
      ans_next_noalloc_q <= take_noalloc;
      ans_next_resp_q <= take_resp;
      ans_next_poison_q <= take_poison;
      ans_next_addr_q <= take_addr;
      ans_next_set_q <= take_set;
      ans_next_way_q <= take_way;
      ans_next_part_q <= take_part;
      ans_next_pf_q <= take_pf;
    end
    if (ans_load_new & ans_take_done) ans_next_line_q <= buf_done_line;
    else if (~ans_take_load & ans_next_rd_q) ans_next_line_q <= buf_ans_rdata;
    if (ans_next_row_q) ans_next_tgt_q <= ans_row_rdata;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ans_act_q <= 1'b0;
      ans_rret_q <= 1'b0;
      ans_wdone_q <= 1'b0;
      ans_rret_out_q <= 1'b0;
      ans_wdone_out_q <= 1'b0;
      ans_idx_q <= {MSHR_W{1'b0}};
      ans_k_q <= {TCNT_W{1'b0}};
      ans_cnt_q <= {TCNT_W{1'b0}};
      ans_bw_q <= 1'b0;
      ans_fu_q <= {PIPES{1'b0}};
      ans_fu_taken_q <= 1'b0;
      ans_err_evt_q <= 1'b0;
    end else begin
      ans_rret_q <= ans_left_next & ~ans_write_next;
      ans_wdone_q <= ans_left_next & ans_write_next;
      ans_rret_out_q <= ans_left_next & ~ans_write_next;
      ans_wdone_out_q <= ans_left_next & ans_write_next;
      ans_fu_taken_q <= ans_act_q & ans_fupd_ready;
      ans_err_evt_q <= ans_start & ans_next_resp_q[1];
      if (ans_start) begin
        ans_act_q <= 1'b1;
        ans_idx_q <= ans_next_idx_q;
        ans_k_q   <= {TCNT_W{1'b0}};
        ans_cnt_q <= ans_next_cnt_q;
        ans_bw_q  <= ~ans_next_noalloc_q & ~ans_next_resp_q[1];
        for (e = 0; e < PIPES; e = e + 1) begin
          ans_fu_q[e] <= ~ans_next_noalloc_q & ans_next_resp_q[1] & (ans_next_set_q[0] == e[0]);
        end
      end else begin
        if (ans_finish) ans_act_q <= 1'b0;
        if (ans_adv) ans_k_q <= ans_k_q + 1'b1;
        if (dat_fill_ready) ans_bw_q <= 1'b0;
        ans_fu_q <= ans_fu_q & ~tag_fupd_ready;
      end
    end
  end

  always @(posedge clk) begin
    if (ans_start) begin
      ans_line_q <= ans_next_line;
      ans_tgt_q <= ans_next_tgt;
      ans_cur_q <= ans_next_tgt[TIDX_W-1:0];
      ans_kind_q <= ans_next_kind_q;
      ans_rresp_q <= ans_next_resp_q[1] ? ans_next_resp_q : (|ans_next_poison_q) ? RESP_SLVERR : RESP_OKAY;
      ans_wresp_q <= ans_next_resp_q[1] ? ans_next_resp_q : RESP_OKAY;
      ans_poison_q <= ans_next_poison_q;
      ans_addr_q <= ans_next_addr_q;
      ans_set_q <= ans_next_set_q;
      ans_way_q <= ans_next_way_q;
      ans_part_q <= ans_next_part_q;
      ans_pf_q <= ans_next_pf_q;
    end else if (ans_adv) begin
      ans_cur_q <= ans_tgt_q[ans_k_up[TGT_W-1:0]*TGT_ENT_W+:TIDX_W];
    end
  end

  // The release leaves a flop, because the finish follows the readies of the same cycle. Its
  // partition also goes back to the commit answers, since the quota count is a cycle behind.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msh_rel_evt <= 1'b0;
      msh_rel_pf <= 1'b0;
      ans_rel_hot <= {PARTS{1'b0}};
    end else begin
      msh_rel_evt <= ans_finish;
      if (ans_finish) msh_rel_pf <= ans_pf_q;
      for (e = 0; e < PARTS; e = e + 1) begin
        ans_rel_hot[e] <= ans_finish & (ans_part_q == e[PART_W-1:0]);
      end
    end
  end

  // answers
  assign msh_rret_valid = ans_rret_out_q;
  assign msh_rret_rob = ans_cur_q[ROB_W-1:0];
  assign msh_rret_data = ans_line_q;
  assign msh_rret_resp = ans_rresp_q;
  assign msh_wdone_valid = ans_wdone_out_q;
  assign msh_wdone_wdb = ans_cur_q[WDB_W-1:0];
  assign msh_wdone_resp = ans_wresp_q;

  // bank write; the flag is set only at a start and cleared by the ready, so it implies an
  // active engine
  assign msh_fill_valid = ans_bw_q;
  assign msh_fill_bank = ans_set_q[1:0];
  assign msh_fill_data = ans_line_q;
  assign msh_fill_poison = ans_poison_q;

  generate
    if (SET_W > 2) begin : g_row_wide
      assign msh_fill_row = {ans_set_q[SET_W-1:2], ans_way_q};
    end else begin : g_row_way
      assign msh_fill_row = ans_way_q;
    end
  endgenerate

  // fill-side update after a fill error, one flag per pipe
  assign msh_fupd_valid = ans_fu_q;
  assign msh_fupd_set = ans_set_q;
  assign msh_fupd_way = ans_way_q;
  assign msh_fupd_addr = ans_addr_q;

  assign msh_err_valid = ans_err_evt_q;
  assign msh_err_code = ERR_FILL;
  assign msh_err_info = ans_addr_q;

  assign ans_idx = ans_idx_q;
  assign ans_part = ans_part_q;

endmodule
