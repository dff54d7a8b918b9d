module fl_wbb_prop #(
    parameter integer BUILD = 0
) (
    clk,
    rst_n,
    tag_bcmd_valid,
    tag_bcmd_op,
    tag_bcmd_idx,
    tag_bcmd_addr,
    tag_bcmd_fire,
    wbb_bcmd_nak,
    wbb_bcmd_alloc_idx,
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
    snd_idx_q
);
  `include "fl_params.vh"
  `include "fl_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [PIPES-1:0] tag_bcmd_valid;
  input logic [PIPES*BCMD_W-1:0] tag_bcmd_op;
  input logic [PIPES*WBB_W-1:0] tag_bcmd_idx;
  input logic [PIPES*LA_W-1:0] tag_bcmd_addr;
  input logic [PIPES-1:0] tag_bcmd_fire;
  input logic [PIPES*NAK_W-1:0] wbb_bcmd_nak;
  input logic [PIPES*WBB_W-1:0] wbb_bcmd_alloc_idx;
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

  logic [PIPES-1:0] push;
  logic [PIPES-1:0] cancel;
  logic [PIPES-1:0] go;
  logic [PIPES-1:0] line_held;
  logic [PIPES*SET_W-1:0] cmd_set;

  for (genvar p = 0; p < PIPES; p++) begin : g_pipe
    wire [BCMD_W-1:0] op = tag_bcmd_op[p*BCMD_W+:BCMD_W];
    assign push[p] = tag_bcmd_valid[p] && (op == BCMD_PUSH_VICTIM || op == BCMD_PUSH_PARTIAL);
    assign cancel[p] = tag_bcmd_valid[p] && (op == BCMD_TAKE || op == BCMD_DROP);
    assign go[p] = tag_bcmd_valid[p] && tag_bcmd_fire[p];

    fl_set_hash #(
        .BUILD(BUILD)
    ) u_hash (
        .line_addr(tag_bcmd_addr[p*LA_W+:LA_W]),
        .set(cmd_set[p*SET_W+:SET_W])
    );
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

  // the pipe fires only a command every owner accepted, on a line of its own sets
  for (genvar p = 0; p < PIPES; p++) begin : g_env
    m_fire_valid :
    assume property (@(posedge clk) !tag_bcmd_fire[p] || tag_bcmd_valid[p]);
    m_fire_clean :
    assume property (@(posedge clk) !go[p] || wbb_bcmd_nak[p*NAK_W+:NAK_W] == NAK_NONE);
    m_pipe_set :
    assume property (@(posedge clk) !tag_bcmd_valid[p] || cmd_set[p*SET_W] == p[0]);
    // a push is made only after the pipe's own lookup found no unsent entry of the line
    m_push_new :
    assume property (@(posedge clk) !(go[p] && push[p]) || !line_held[p]);
  end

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
        if (go[p] && push[p]) cancelled_q[wbb_bcmd_alloc_idx[p*WBB_W+:WBB_W]] <= 1'b0;
      end
    end
  end

  logic two_live;
  logic push_on_occupied;

  always_comb begin
    two_live = 1'b0;
    for (int i = 0; i < WBBS; i++) begin
      for (int j = i + 1; j < WBBS; j++) begin
        if (ent_live_q[i] && ent_live_q[j] && ent_addr_q[i] == ent_addr_q[j]) two_live = 1'b1;
      end
    end
    push_on_occupied = 1'b0;
    for (int p = 0; p < PIPES; p++) begin
      if (go[p] && push[p] && ent_occ_q[wbb_bcmd_alloc_idx[p*WBB_W+:WBB_W]]) push_on_occupied = 1'b1;
    end
    if (&(go & push) && wbb_bcmd_alloc_idx[0+:WBB_W] == wbb_bcmd_alloc_idx[WBB_W+:WBB_W])
      push_on_occupied = 1'b1;
  end

  // one-expression forms, proved
  p_one_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !two_live);
  p_push_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) !push_on_occupied);
  p_live_occupied :
  assert property (@(posedge clk) disable iff (!rst_n) (ent_live_q & ~ent_occ_q) == '0);
  p_cancelled_not_live :
  assert property (@(posedge clk) disable iff (!rst_n) (cancelled_q & ent_live_q) == '0);
  p_cancelled_not_sent :
  assert property (@(posedge clk) disable iff (!rst_n) !wbb_mwr_valid || !cancelled_q[snd_idx_q]);
  p_sent_live :
  assert property (@(posedge clk) disable iff (!rst_n) !wbb_mwr_valid || ent_live_q[snd_idx_q]);

`ifndef FORMAL
  // concurrent forms for simulation
  for (genvar p = 0; p < PIPES; p++) begin : g_sva
    s_push_free_slot :
    assert property (@(posedge clk) disable iff (!rst_n)
        go[p] && push[p] |-> !ent_occ_q[wbb_bcmd_alloc_idx[p*WBB_W+:WBB_W]]);
    s_cancel_leaves :
    assert property (@(posedge clk) disable iff (!rst_n)
        go[p] && cancel[p] |=> !ent_live_q[$past(tag_bcmd_idx[p*WBB_W+:WBB_W])]);
  end
  s_sent_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      wbb_mwr_valid |-> ent_live_q[snd_idx_q] && !cancelled_q[snd_idx_q]);
`endif

endmodule

bind fl_wbb fl_wbb_prop #(
    .BUILD(BUILD)
) u_fl_wbb_prop (
    .clk(clk),
    .rst_n(rst_n),
    .tag_bcmd_valid(tag_bcmd_valid),
    .tag_bcmd_op(tag_bcmd_op),
    .tag_bcmd_idx(tag_bcmd_idx),
    .tag_bcmd_addr(tag_bcmd_addr),
    .tag_bcmd_fire(tag_bcmd_fire),
    .wbb_bcmd_nak(wbb_bcmd_nak),
    .wbb_bcmd_alloc_idx(wbb_bcmd_alloc_idx),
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
    .snd_idx_q(snd_idx_q)
);
