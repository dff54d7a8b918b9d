module fl_wbb_prop #(
    parameter integer BUILD = 0
) (
    clk,
    rst_n,
    tag_cand_valid,
    tag_cand_src,
    tag_cand_addr,
    tag_cand_part,
    tag_cand_miss,
    tag_cand_push,
    tag_cand_bhit,
    tag_cand_bidx,
    tag_s5_commit,
    tag_s5_leave,
    tag_s5_hold,
    wbb_ans_nak,
    wbb_push_nak,
    wbb_credit_valid,
    wbb_credit_idx,
    tag_bcmd_valid,
    tag_bcmd_op,
    tag_bcmd_idx,
    tag_bcmd_addr,
    tag_bcmd_part,
    tag_bcmd_mnt,
    tag_bcmd_fire,
    dat_vic_valid,
    dat_vic_wbb,
    wbb_mwr_valid,
    mem_mwr_ready,
    wbb_mwr_addr,
    ent_occ_q,
    ent_live_q,
    ent_full_q,
    ent_dat_q,
    ent_addr_q,
    snd_idx_q,
    prm_vec
);
  `include "fl_params.vh"
  `include "fl_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [PIPES-1:0] tag_cand_valid;
  input logic [PIPES*MSRC_W-1:0] tag_cand_src;
  input logic [PIPES*LA_W-1:0] tag_cand_addr;
  input logic [PIPES*PART_W-1:0] tag_cand_part;
  input logic [PIPES-1:0] tag_cand_miss;
  input logic [PIPES-1:0] tag_cand_push;
  input logic [PIPES-1:0] tag_cand_bhit;
  input logic [PIPES*WBB_W-1:0] tag_cand_bidx;
  input logic [PIPES-1:0] tag_s5_commit;
  input logic [PIPES-1:0] tag_s5_leave;
  input logic [PIPES-1:0] tag_s5_hold;
  input logic [PIPES*NAK_W-1:0] wbb_ans_nak;
  input logic [PIPES*NAK_W-1:0] wbb_push_nak;
  input logic [PIPES-1:0] wbb_credit_valid;
  input logic [PIPES*WBB_W-1:0] wbb_credit_idx;
  input logic [PIPES-1:0] tag_bcmd_valid;
  input logic [PIPES*BCMD_W-1:0] tag_bcmd_op;
  input logic [PIPES*WBB_W-1:0] tag_bcmd_idx;
  input logic [PIPES*LA_W-1:0] tag_bcmd_addr;
  input logic [PIPES*PART_W-1:0] tag_bcmd_part;
  input logic [PIPES-1:0] tag_bcmd_mnt;
  input logic [PIPES-1:0] tag_bcmd_fire;
  input logic dat_vic_valid;
  input logic [WBB_W-1:0] dat_vic_wbb;
  input logic wbb_mwr_valid;
  input logic mem_mwr_ready;
  input logic [LA_W-1:0] wbb_mwr_addr;
  input logic [WBBS-1:0] ent_occ_q;
  input logic [WBBS-1:0] ent_live_q;
  input logic [WBBS-1:0] ent_full_q;
  input logic [WBBS-1:0] ent_dat_q;
  input logic [LA_W-1:0] ent_addr_q[WBBS];
  input logic [WBB_W-1:0] snd_idx_q;
  input logic [WBBS-1:0] prm_vec;

  logic [PIPES-1:0] push;
  logic [PIPES-1:0] named;
  logic [PIPES-1:0] cancel;
  logic [PIPES-1:0] go;
  logic [PIPES-1:0] line_held;
  logic [PIPES*SET_W-1:0] cmd_set;
  logic [PIPES*SET_W-1:0] cand_set;

  for (genvar p = 0; p < PIPES; p++) begin : g_pipe
    wire [BCMD_W-1:0] op = tag_bcmd_op[p*BCMD_W+:BCMD_W];
    assign push[p] = tag_bcmd_valid[p] && (op == BCMD_PUSH_VICTIM || op == BCMD_PUSH_PARTIAL);
    assign named[p] = tag_bcmd_valid[p] && (op == BCMD_TAKE || op == BCMD_COPY || op == BCMD_DROP);
    assign cancel[p] = tag_bcmd_valid[p] && (op == BCMD_TAKE || op == BCMD_DROP);
    assign go[p] = tag_bcmd_valid[p] && tag_bcmd_fire[p];

    fl_set_hash #(
        .BUILD(BUILD)
    ) u_hash (
        .line_addr(tag_bcmd_addr[p*LA_W+:LA_W]),
        .set(cmd_set[p*SET_W+:SET_W])
    );

    fl_set_hash #(
        .BUILD(BUILD)
    ) u_cand_hash (
        .line_addr(tag_cand_addr[p*LA_W+:LA_W]),
        .set(cand_set[p*SET_W+:SET_W])
    );

    // the request in stage 5 as the pipe loaded it: the candidate's lookup and source
    logic s5_valid_q;
    logic s5_bhit_q;
    logic s5_miss_q;
    logic s5_push_q;
    logic [WBB_W-1:0] s5_bidx_q;
    logic [LA_W-1:0] s5_addr_q;
    logic [PART_W-1:0] s5_part_q;
    logic [MSRC_W-1:0] s5_src_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        s5_valid_q <= 1'b0;
      end else if (!tag_s5_hold[p]) begin
        s5_valid_q <= tag_cand_valid[p];
        s5_bhit_q  <= tag_cand_bhit[p];
        s5_miss_q  <= tag_cand_miss[p];
        s5_push_q  <= tag_cand_push[p];
        s5_bidx_q  <= tag_cand_bidx[p*WBB_W+:WBB_W];
        s5_addr_q  <= tag_cand_addr[p*LA_W+:LA_W];
        s5_part_q  <= tag_cand_part[p*PART_W+:PART_W];
        s5_src_q   <= tag_cand_src[p*MSRC_W+:MSRC_W];
      end
    end

    // the command of a held stage 5 as it stood in the cycle before
    wire [BCMD_W+WBB_W+LA_W+PART_W:0] cmd_now = {
      op,
      tag_bcmd_idx[p*WBB_W+:WBB_W],
      tag_bcmd_addr[p*LA_W+:LA_W],
      tag_bcmd_part[p*PART_W+:PART_W],
      tag_bcmd_mnt[p]
    };
    logic [BCMD_W+WBB_W+LA_W+PART_W:0] cmd_q;
    logic cmd_valid_q;
    logic held_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q <= 1'b0;
      end else begin
        held_q <= tag_s5_hold[p];
        cmd_q <= cmd_now;
        cmd_valid_q <= tag_bcmd_valid[p];
      end
    end

`ifdef FORMAL
    // stage 5 commits, leaves or holds while it is loaded, and holds its command registers
    m_status :
    assume property (@(posedge clk) disable iff (!rst_n) s5_valid_q ?
        ({2'd0, tag_s5_commit[p]} + {2'd0, tag_s5_leave[p]} + {2'd0, tag_s5_hold[p]}) == 3'd1 :
        !(tag_s5_commit[p] || tag_s5_leave[p] || tag_s5_hold[p] || tag_bcmd_valid[p]));
    m_held_stable :
    assume property (@(posedge clk) disable iff (!rst_n) !held_q ||
        (cmd_now == cmd_q && tag_bcmd_valid[p] == cmd_valid_q));
    m_fire :
    assume property (@(posedge clk) tag_bcmd_fire[p] == (tag_bcmd_valid[p] && tag_s5_commit[p]));

    // the command follows the candidate's lookup and source, on a line of the pipe's own sets
    m_named_lookup :
    assume property (@(posedge clk) !named[p] ||
        (s5_bhit_q && tag_bcmd_idx[p*WBB_W+:WBB_W] == s5_bidx_q &&
        tag_bcmd_addr[p*LA_W+:LA_W] == s5_addr_q));
    m_push_source :
    assume property (@(posedge clk) !push[p] || (s5_push_q && !s5_bhit_q && (tag_bcmd_mnt[p] ?
        s5_src_q == MSRC_MAINT : (s5_src_q != MSRC_MAINT && s5_src_q != MSRC_FILLUPD &&
        tag_bcmd_part[p*PART_W+:PART_W] == s5_part_q))));
    m_partial_source :
    assume property (@(posedge clk) !(push[p] && op == BCMD_PUSH_PARTIAL) ||
        (s5_src_q == MSRC_WRITE && s5_miss_q && !tag_bcmd_mnt[p]));
    m_pipe_set :
    assume property (@(posedge clk) !tag_bcmd_valid[p] || cmd_set[p*SET_W] == p[0]);
    m_cand_set :
    assume property (@(posedge clk) !tag_cand_valid[p] || cand_set[p*SET_W] == p[0]);

    // a command fires only on the registered answers; a push only for a line no entry holds
    m_fire_named :
    assume property (@(posedge clk) !(go[p] && named[p]) || wbb_ans_nak[p*NAK_W+:NAK_W] == NAK_NONE);
    m_fire_push :
    assume property (@(posedge clk) !(go[p] && push[p]) ||
        (wbb_credit_valid[p] && wbb_push_nak[p*NAK_W+:NAK_W] == NAK_NONE && !line_held[p]));
`endif
  end

  always_comb begin
    for (int p = 0; p < PIPES; p++) begin
      line_held[p] = 1'b0;
      for (int e = 0; e < WBBS; e++) begin
        if (ent_live_q[e] && ent_addr_q[e] == tag_bcmd_addr[p*LA_W+:LA_W]) line_held[p] = 1'b1;
      end
    end
  end

`ifdef FORMAL
  // reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  m_reset :
  assume property (@(posedge clk) disable iff (1'b0) rst_n == !init_q);

  // victim data comes once, for a victim entry waiting for it
  m_victim_data :
  assume property (@(posedge clk) !dat_vic_valid ||
      (ent_occ_q[dat_vic_wbb] && ent_full_q[dat_vic_wbb] && !ent_dat_q[dat_vic_wbb]));
`endif

  // entries taken or dropped by a pipe since their last push
  logic [WBBS-1:0] cancelled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancelled_q <= '0;
    end else begin
      for (int p = 0; p < PIPES; p++) begin
        if (go[p] && cancel[p]) cancelled_q[tag_bcmd_idx[p*WBB_W+:WBB_W]] <= 1'b1;
      end
      for (int p = 0; p < PIPES; p++) begin
        if (go[p] && push[p]) cancelled_q[wbb_credit_idx[p*WBB_W+:WBB_W]] <= 1'b0;
      end
    end
  end

  logic two_live;
  logic push_on_occupied;
  logic credit_taken;

  always_comb begin
    two_live = 1'b0;
    for (int i = 0; i < WBBS; i++) begin
      for (int j = i + 1; j < WBBS; j++) begin
        if (ent_live_q[i] && ent_live_q[j] && ent_addr_q[i] == ent_addr_q[j]) two_live = 1'b1;
      end
    end
    push_on_occupied = 1'b0;
    credit_taken = 1'b0;
    for (int p = 0; p < PIPES; p++) begin
      if (go[p] && push[p] && ent_occ_q[wbb_credit_idx[p*WBB_W+:WBB_W]]) push_on_occupied = 1'b1;
      if (wbb_credit_valid[p] && (ent_occ_q[wbb_credit_idx[p*WBB_W+:WBB_W]] ||
          ent_live_q[wbb_credit_idx[p*WBB_W+:WBB_W]]))
        credit_taken = 1'b1;
    end
    if (&wbb_credit_valid && wbb_credit_idx[0+:WBB_W] == wbb_credit_idx[WBB_W+:WBB_W]) credit_taken = 1'b1;
  end

  // one-expression forms, proved
  p_one_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !two_live);
  p_push_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !push_on_occupied);
  p_credit_free :
  assert property (@(posedge clk) disable iff (!rst_n) !credit_taken);
  p_live_occupied :
  assert property (@(posedge clk) disable iff (!rst_n) (ent_live_q & ~ent_occ_q) == '0);
  p_cancelled_not_live :
  assert property (@(posedge clk) disable iff (!rst_n) (cancelled_q & ent_live_q) == '0);
  p_cancelled_not_sent :
  assert property (@(posedge clk) disable iff (!rst_n) !wbb_mwr_valid || !cancelled_q[snd_idx_q]);
  p_sent_live :
  assert property (@(posedge clk) disable iff (!rst_n) !wbb_mwr_valid || ent_live_q[snd_idx_q]);
  p_promise_live :
  assert property (@(posedge clk) disable iff (!rst_n) (prm_vec & ~ent_live_q) == '0);
  p_promise_not_sent :
  assert property (@(posedge clk) disable iff (!rst_n) !wbb_mwr_valid || !prm_vec[snd_idx_q]);

`ifndef FORMAL
  // concurrent forms for simulation
  for (genvar p = 0; p < PIPES; p++) begin : g_sva
    s_push_free_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        go[p] && push[p] |-> !ent_occ_q[wbb_credit_idx[p*WBB_W+:WBB_W]]);
    s_cancel_leaves :
    assert property (@(posedge clk) disable iff (!rst_n) go[p] && cancel[p] |=> !ent_live_q[$past(
        tag_bcmd_idx[p*WBB_W+:WBB_W]
    )]);
  end
  s_sent_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      wbb_mwr_valid |-> ent_live_q[snd_idx_q] && !cancelled_q[snd_idx_q] && !prm_vec[snd_idx_q]);
`endif

endmodule

bind fl_wbb fl_wbb_prop #(
    .BUILD(BUILD)
) u_fl_wbb_prop (
    .clk(clk),
    .rst_n(rst_n),
    .tag_cand_valid(tag_cand_valid),
    .tag_cand_src(tag_cand_src),
    .tag_cand_addr(tag_cand_addr),
    .tag_cand_part(tag_cand_part),
    .tag_cand_miss(tag_cand_miss),
    .tag_cand_push(tag_cand_push),
    .tag_cand_bhit(tag_cand_bhit),
    .tag_cand_bidx(tag_cand_bidx),
    .tag_s5_commit(tag_s5_commit),
    .tag_s5_leave(tag_s5_leave),
    .tag_s5_hold(tag_s5_hold),
    .wbb_ans_nak(wbb_ans_nak),
    .wbb_push_nak(wbb_push_nak),
    .wbb_credit_valid(wbb_credit_valid),
    .wbb_credit_idx(wbb_credit_idx),
    .tag_bcmd_valid(tag_bcmd_valid),
    .tag_bcmd_op(tag_bcmd_op),
    .tag_bcmd_idx(tag_bcmd_idx),
    .tag_bcmd_addr(tag_bcmd_addr),
    .tag_bcmd_part(tag_bcmd_part),
    .tag_bcmd_mnt(tag_bcmd_mnt),
    .tag_bcmd_fire(tag_bcmd_fire),
    .dat_vic_valid(dat_vic_valid),
    .dat_vic_wbb(dat_vic_wbb),
    .wbb_mwr_valid(wbb_mwr_valid),
    .mem_mwr_ready(mem_mwr_ready),
    .wbb_mwr_addr(wbb_mwr_addr),
    .ent_occ_q(ent_occ_q),
    .ent_live_q(ent_live_q),
    .ent_full_q(ent_full_q),
    .ent_dat_q(ent_dat_q),
    .ent_addr_q(ent_addr_q),
    .snd_idx_q(snd_idx_q),
    .prm_vec(prm_vec)
);
