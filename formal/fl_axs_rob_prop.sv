module fl_axs_rob_prop #(
    parameter integer BUILD = 0
) (
    clk,
    rst_n,
    rob_free_valid,
    rob_free_idx,
    alloc_fire,
    alloc_id,
    alloc_slot,
    slot_ids,
    slot_load,
    slot_load_id,
    slot_match_q,
    s_rvalid,
    s_rready,
    s_rid,
    r_active_q,
    r_done,
    r_idx_q,
    ent_valid,
    ent_sent,
    ent_tail,
    ent_predv,
    ent_next,
    ent_id,
    r_succ_valid_q,
    r_succ_idx_q,
    link_valid_q,
    link_pred_q,
    link_idx_q
);
  `include "fl_params.vh"

  input logic clk;
  input logic rst_n;
  input logic rob_free_valid;
  input logic [ROB_W-1:0] rob_free_idx;
  input logic alloc_fire;
  input logic [AXI_ID_W-1:0] alloc_id;
  input logic [SPLIT_BURSTS-1:0] alloc_slot;
  input logic [SPLIT_BURSTS*AXI_ID_W-1:0] slot_ids;
  input logic [SPLIT_BURSTS-1:0] slot_load;
  input logic [AXI_ID_W-1:0] slot_load_id;
  input logic [SPLIT_BURSTS*ROBS-1:0] slot_match_q;
  input logic s_rvalid;
  input logic s_rready;
  input logic [AXI_ID_W-1:0] s_rid;
  input logic r_active_q;
  input logic r_done;
  input logic [ROB_W-1:0] r_idx_q;
  input logic [ROBS-1:0] ent_valid;
  input logic [ROBS-1:0] ent_sent;
  input logic [ROBS-1:0] ent_tail;
  input logic [ROBS-1:0] ent_predv;
  input logic [ROB_W-1:0] ent_next[ROBS];
  input logic [AXI_ID_W-1:0] ent_id[ROBS];
  input logic r_succ_valid_q;
  input logic [ROB_W-1:0] r_succ_idx_q;
  input logic link_valid_q;
  input logic [ROB_W-1:0] link_pred_q;
  input logic [ROB_W-1:0] link_idx_q;

`ifdef FORMAL
  // reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  m_reset :
  assume property (@(posedge clk) disable iff (1'b0) rst_n == !init_q);

  // the burst splitter takes only the offered free entry
  m_alloc_offered :
  assume property (@(posedge clk) !alloc_fire || rob_free_valid);

  // and names the one slot whose id it allocates
  logic [AXI_ID_W-1:0] slot_id_sel;
  always_comb begin
    slot_id_sel = '0;
    for (int s = 0; s < SPLIT_BURSTS; s++) begin
      if (alloc_slot[s]) slot_id_sel = slot_id_sel | slot_ids[s*AXI_ID_W+:AXI_ID_W];
    end
  end
  m_alloc_slot :
  assume property (@(posedge clk) !alloc_fire || (alloc_slot != '0 && (alloc_slot & (alloc_slot - 1'b1)) == '0 &&
      slot_id_sel == alloc_id));

  // a slot's id changes only where the burst splitter says that the slot takes a burst
  logic [SPLIT_BURSTS*AXI_ID_W-1:0] slot_ids_expect_q;
  logic slot_ids_known_q = 1'b0;
  always_ff @(posedge clk) begin
    slot_ids_known_q <= rst_n;
    for (int s = 0; s < SPLIT_BURSTS; s++) begin
      slot_ids_expect_q[s*AXI_ID_W+:AXI_ID_W] <= slot_load[s] ? slot_load_id : slot_ids[s*AXI_ID_W+:AXI_ID_W];
    end
  end
  m_slot_ids :
  assume property (@(posedge clk) !slot_ids_known_q || slot_ids == slot_ids_expect_q);
`endif

  // line requests in flight, their ids, and which were allocated while another of the id waited
  logic [ROBS-1:0] open_q;
  logic [AXI_ID_W-1:0] id_q[ROBS];
  logic [ROBS-1:0] behind_q[ROBS];
  logic [ROB_W-1:0] line_idx_q;
  logic line_mid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      line_mid_q <= 1'b0;
      line_idx_q <= '0;
      for (int i = 0; i < ROBS; i++) begin
        id_q[i] <= '0;
        behind_q[i] <= '0;
      end
    end else begin
      if (r_done) begin
        open_q[r_idx_q] <= 1'b0;
        for (int i = 0; i < ROBS; i++) behind_q[i][r_idx_q] <= 1'b0;
      end
      if (alloc_fire) begin
        open_q[rob_free_idx] <= 1'b1;
        id_q[rob_free_idx] <= alloc_id;
        for (int i = 0; i < ROBS; i++) begin
          behind_q[rob_free_idx][i] <= open_q[i] && id_q[i] == alloc_id && !(r_done && r_idx_q == i[ROB_W-1:0]);
        end
      end
      line_mid_q <= s_rvalid && !(s_rready && r_done);
      if (s_rvalid) line_idx_q <= r_idx_q;
    end
  end

  logic order_bad;
  logic [ROBS-1:0] waits_on;

  always_comb begin
    waits_on = behind_q[r_idx_q];
    order_bad = r_done && (|(waits_on & open_q));
  end

  // one-expression forms, proved
  p_same_id_order :
  assert property (@(posedge clk) disable iff (!rst_n) !order_bad);
  p_release_open :
  assert property (@(posedge clk) disable iff (!rst_n) !r_done || open_q[r_idx_q]);
  p_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_fire || !open_q[rob_free_idx]);
  p_rid :
  assert property (@(posedge clk) disable iff (!rst_n) !s_rvalid || s_rid == id_q[r_idx_q]);
  p_line_unbroken :
  assert property (@(posedge clk) disable iff (!rst_n) !(line_mid_q && s_rvalid) || r_idx_q == line_idx_q);

  // the buffer's own same-id chain matches the order kept here, which makes the proof inductive
  logic chain_ok;
  logic [ROBS-1:0] linked;
  logic [ROB_W-1:0] next_idx[ROBS];

  always_comb begin
    chain_ok = (open_q == ent_valid) && (!rob_free_valid || !ent_valid[rob_free_idx]) &&
        ((ent_valid & ent_sent) == ((r_active_q ? {{(ROBS - 1) {1'b0}}, 1'b1} : '0) << r_idx_q)) &&
        (!r_active_q || behind_q[r_idx_q] == '0);
    for (int j = 0; j < ROBS; j++) begin
      next_idx[j] = (link_valid_q && link_pred_q == j[ROB_W-1:0]) ? link_idx_q : ent_next[j];
    end
    if (r_active_q && (r_succ_valid_q == ent_tail[r_idx_q])) chain_ok = 1'b0;
    if (r_active_q && r_succ_valid_q && r_succ_idx_q != next_idx[r_idx_q]) chain_ok = 1'b0;
    if (link_valid_q && (!open_q[link_pred_q] || ent_tail[link_pred_q])) chain_ok = 1'b0;
    linked = '0;
    for (int j = 0; j < ROBS; j++) begin
      if (open_q[j] && !ent_tail[j]) linked[next_idx[j]] = 1'b1;
    end
    for (int j = 0; j < ROBS; j++) begin
      if (open_q[j]) begin
        if (id_q[j] != ent_id[j]) chain_ok = 1'b0;
        if ((behind_q[j] & ~open_q) != '0 || behind_q[j][j]) chain_ok = 1'b0;
        if (ent_predv[j] != linked[j]) chain_ok = 1'b0;
        if (!ent_predv[j] && behind_q[j] != '0) chain_ok = 1'b0;
        if (!ent_tail[j]) begin
          if (!open_q[next_idx[j]] || behind_q[next_idx[j]] != (behind_q[j] | (ROBS'(1) << j)))
            chain_ok = 1'b0;
        end
        if (ent_tail[j] == (|({ROBS{1'b1}} & open_q & tail_above(j)))) chain_ok = 1'b0;
        for (int i = 0; i < ROBS; i++) begin
          if (i != j && open_q[i] && id_q[i] == id_q[j] && behind_q[j][i] == behind_q[i][j]) chain_ok = 1'b0;
          if (behind_q[j][i] && id_q[i] != id_q[j]) chain_ok = 1'b0;
        end
      end
    end
  end

  function automatic logic [ROBS-1:0] tail_above(input int j);
    for (int k = 0; k < ROBS; k++) tail_above[k] = behind_q[k][j];
  endfunction

  p_chain :
  assert property (@(posedge clk) disable iff (!rst_n) chain_ok);

  // the match bits of every live entry equal a compare of the ids
  logic match_ok;
  always_comb begin
    match_ok = 1'b1;
    for (int s = 0; s < SPLIT_BURSTS; s++) begin
      for (int j = 0; j < ROBS; j++) begin
        if (ent_valid[j] && slot_match_q[s*ROBS+j] != (slot_ids[s*AXI_ID_W+:AXI_ID_W] == ent_id[j])) begin
          match_ok = 1'b0;
        end
      end
    end
  end

  p_slot_match :
  assert property (@(posedge clk) disable iff (!rst_n) match_ok);

`ifndef FORMAL
  // concurrent forms for simulation
  s_same_id_order :
  assert property (@(posedge clk) disable iff (!rst_n) r_done |-> (behind_q[r_idx_q] & open_q) == '0);
  s_line_unbroken :
  assert property (@(posedge clk) disable iff (!rst_n) s_rvalid && !(s_rready && r_done) |=>
      s_rvalid && $stable(r_idx_q) && $stable(s_rid));
`endif

endmodule

bind fl_axs_rob fl_axs_rob_prop #(
    .BUILD(BUILD)
) u_fl_axs_rob_prop (
    .clk(clk),
    .rst_n(rst_n),
    .rob_free_valid(rob_free_valid),
    .rob_free_idx(rob_free_idx),
    .alloc_fire(alloc_fire),
    .alloc_id(alloc_id),
    .alloc_slot(alloc_slot),
    .slot_ids(slot_ids),
    .slot_load(slot_load),
    .slot_load_id(slot_load_id),
    .slot_match_q(slot_match_q),
    .s_rvalid(s_rvalid),
    .s_rready(s_rready),
    .s_rid(s_rid),
    .r_active_q(r_active_q),
    .r_done(r_done),
    .r_idx_q(r_idx_q),
    .ent_valid(ent_valid),
    .ent_sent(ent_sent),
    .ent_tail(ent_tail),
    .ent_predv(ent_predv),
    .ent_next(ent_next),
    .ent_id(ent_id),
    .r_succ_valid_q(r_succ_valid_q),
    .r_succ_idx_q(r_succ_idx_q),
    .link_valid_q(link_valid_q),
    .link_pred_q(link_pred_q),
    .link_idx_q(link_idx_q)
);
