module fl_axs_chk #(
    parameter integer BUILD = 0,
    parameter integer PART_BITS = 4,
    parameter integer PART_N = 16,
    parameter integer WDB_N = 32,
    parameter integer ROB_N = 128,
    parameter integer SLOT_N = 8
) (
    input logic clk,
    input logic rst_n,
    input logic mnt_ready,
    input logic s_awvalid,
    input logic s_awready,
    input logic [11:0] s_awid,
    input logic [63:0] s_awaddr,
    input logic [7:0] s_awlen,
    input logic [2:0] s_awsize,
    input logic [1:0] s_awburst,
    input logic s_wvalid,
    input logic s_wready,
    input logic [511:0] s_wdata,
    input logic [63:0] s_wstrb,
    input logic s_wlast,
    input logic s_bvalid,
    input logic s_bready,
    input logic [11:0] s_bid,
    input logic [1:0] s_bresp,
    input logic s_arvalid,
    input logic s_arready,
    input logic [11:0] s_arid,
    input logic [63:0] s_araddr,
    input logic [7:0] s_arlen,
    input logic [2:0] s_arsize,
    input logic [1:0] s_arburst,
    input logic s_rvalid,
    input logic s_rready,
    input logic [11:0] s_rid,
    input logic [511:0] s_rdata,
    input logic [1:0] s_rresp,
    input logic s_rlast,
    input logic [1:0] axs_rd_valid,
    input logic [1:0] tag_rd_ready,
    input logic [15:0] axs_rd_rob,
    input logic [127:0] axs_rd_addr,
    input logic [1:0] rd_offer_take,
    input logic [1:0] rd_spare_full,
    input logic rd_retry_fire,
    input logic rd_split_ranked,
    input logic rd_split_room,
    input logic [1:0] axs_wr_valid,
    input logic [1:0] tag_wr_ready,
    input logic [63:0] axs_wr_addr,
    input logic [7:0] axs_wr_wdb,
    input logic [1:0] tag_rans_valid,
    input logic [15:0] tag_rans_rob,
    input logic [1:0] tag_wans_valid,
    input logic [15:0] tag_wans_wdb,
    input logic [3:0] tag_wans_kind,
    input logic msh_wdone_valid,
    input logic [7:0] msh_wdone_wdb,
    input logic [255:0] rob_valid,
    input logic rob_alloc,
    input logic [7:0] rob_alloc_idx,
    input logic [11:0] rob_alloc_id,
    input logic rob_release,
    input logic [7:0] rob_release_idx,
    input logic wr_make,
    input logic [7:0] wr_make_slot,
    input logic [63:0] wr_make_la,
    input logic [2*PART_BITS-1:0] axs_rd_part,
    input logic [PART_BITS-1:0] axs_wr_part,
    input logic axs_wr_full,
    input logic [3:0] tag_rans_kind,
    input logic [1:0] tag_rans_quota,
    input logic [1:0] tag_wans_quota,
    input logic [PART_N-1:0] quota_wait,
    input logic rd_new,
    input logic rd_held_sent,
    input logic hold_cancel,
    input logic [PART_BITS-1:0] rob_alloc_part,
    input logic [PART_BITS-1:0] wr_make_part,
    input logic [255:0] rob_mark,
    input logic [WDB_N-1:0] wr_mark,
    input logic [255:0] rob_pwake,
    input logic [WDB_N-1:0] wr_pwake,
    input logic [PART_N-1:0] mshr_wait,
    input logic rd_take,
    input logic [PART_BITS-1:0] rd_take_part,
    input logic wr_load,
    input logic [7:0] wr_load_wdb,
    input logic wr_load_first,
    input logic [PART_N*32-1:0] entries,
    input logic [511:0] rob_held,
    input logic [511:0] wr_held,
    input logic [3:0] tag_rans_wake,
    input logic [3:0] tag_wans_wake,
    input logic ret_dat_valid,
    input logic ret_msh_valid,
    input logic ret_dat_first,
    input logic ret_msh_first,
    input logic ret_dat_take,
    input logic ret_msh_take,
    input logic wbb_free_evt,
    input logic [1:0] rob_state[ROB_N],
    input logic [1:0] wr_state[WDB_N],
    input logic [1:0] rob_st_park,
    input logic [1:0] wr_st_park,
    input logic r_load,
    input logic [7:0] r_load_idx,
    input logic r_load_ram,
    input logic [255:0] rob_sent,
    input logic [255:0] rob_acc,
    input logic [7:0] ret_dat_idx,
    input logic [7:0] ret_msh_idx,
    input logic ret_dat_pop,
    input logic ret_msh_pop,
    input logic dom_valid,
    input logic [PART_BITS-1:0] dom_part,
    input logic [255:0] r_ready,
    input logic ret_dat_ok,
    input logic ret_msh_ok,
    input logic [255:0] rob_predv,
    input logic [255:0] rob_tail_hit,
    input logic [255:0] rob_tail,
    input logic [11:0] rob_id[ROB_N],
    input logic [SLOT_N-1:0] rob_alloc_slot,
    input logic [SLOT_N*12-1:0] rob_slot_ids,
    input logic [SLOT_N-1:0] rob_slot_load,
    input logic [11:0] rob_r_id,
    input logic rob_r_tail_hit,
    input logic rob_dat_tail_hit,
    input logic rob_msh_tail_hit,
    input logic r_active,
    input logic r_succ_valid,
    input logic [7:0] r_succ_idx
);
  `include "fl_params.vh"
  `include "fl_defs.vh"

  // axi handshakes
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_arvalid && !s_arready |=> s_arvalid && $stable(
      {s_arid, s_araddr, s_arlen, s_arsize, s_arburst}
  ));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_awvalid && !s_awready |=> s_awvalid && $stable(
      {s_awid, s_awaddr, s_awlen, s_awsize, s_awburst}
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_wvalid && !s_wready |=> s_wvalid && $stable(
      {s_wdata, s_wstrb, s_wlast}
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rvalid && !s_rready |=> s_rvalid && $stable(
      {s_rid, s_rdata, s_rresp, s_rlast}
  ));
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_bvalid && !s_bready |=> s_bvalid && $stable(
      {s_bid, s_bresp}
  ));
  // a reset net that starts low from a random power-up state resets the flops only at the first
  // clock edge in simulation, where silicon resets them at once, so the check starts after that edge
  logic started_q;
  initial started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;

  a_closed_until_init :
  assert property (@(posedge clk) started_q && (!rst_n || !mnt_ready) |-> !s_arready && !s_awready && !s_wready);
  // the ports open from a flop of mnt_ready, which must then stay high until reset
  a_ready_held :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_ready |=> mnt_ready);
  // each pipe's offer holds until its pipe takes it, and no line is taken toward a pipe whose
  // second offer register is full
  for (genvar p = 0; p < 2; p++) begin : g_rd_offer
    a_rd_offer_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        axs_rd_valid[p] && !tag_rd_ready[p] |=> axs_rd_valid[p] && $stable(
        {axs_rd_rob[p*ROB_W+:ROB_W], axs_rd_addr[p*LA_W+:LA_W]}
    ));
    a_rd_spare_room :
    assert property (@(posedge clk) disable iff (!rst_n) rd_offer_take[p] |-> !rd_spare_full[p]);
  end
  // a retry never goes beside a new line or a held split, and no ranked split goes to a full pipe
  a_rd_retry_alone :
  assert property (@(posedge clk) disable iff (!rst_n) rd_retry_fire |-> !rd_split_ranked);
  a_rd_split_room :
  assert property (@(posedge clk) disable iff (!rst_n) rd_split_ranked |-> rd_split_room);
  // both pipes take a read line in one cycle
  c_rd_both_taken :
  cover property (@(posedge clk) disable iff (!rst_n) (&(axs_rd_valid & tag_rd_ready)));
  a_wr_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(axs_wr_valid));

  // reorder buffer occupancy
  int rob_count;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_count <= 0;
    end else begin
      rob_count <= rob_count + int'(rob_alloc) - int'(rob_release);
    end
  end
  a_rob_count :
  assert property (@(posedge clk) disable iff (!rst_n) rob_count == $countones(
      rob_valid[ROBS-1:0]
  ) && rob_count <= ROBS);
  a_rob_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) rob_alloc |-> !rob_valid[rob_alloc_idx]);

  // r order per id and one answer per issued request
  int id_order[int][$];
  bit [ROBS-1:0] rd_out;
  bit [WDBS-1:0] wr_out;
  bit [WDBS-1:0] wr_open;
  bit [WDBS-1:0] wr_pend;
  bit [LA_W-1:0] wr_la[WDBS];
  bit [PART_W-1:0] wr_pt[WDBS];
  bit [PART_W-1:0] rob_pt[ROBS];
  longint wr_seq[WDBS];
  longint seq;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_order.delete();
      rd_out = '0;
      wr_out = '0;
      wr_open = '0;
      wr_pend = '0;
      seq = 0;
    end else begin
      if (rob_release) begin
        if (id_order.exists(int'(s_rid)) && id_order[int'(s_rid)].size() > 0) begin
          a_r_order :
          assert (id_order[int'(s_rid)][0] == int'(rob_release_idx))
          else $error("r line of id %0h sent out of order", s_rid);
          void'(id_order[int'(s_rid)].pop_front());
        end else begin
          a_r_known :
          assert (0)
          else $error("r line of id %0h with no entry", s_rid);
        end
      end
      if (rob_alloc) begin
        id_order[int'(rob_alloc_id)].push_back(int'(rob_alloc_idx));
        rob_pt[rob_alloc_idx[ROB_W-1:0]] = rob_alloc_part;
      end

      for (int p = 0; p < PIPES; p++) begin
        if (tag_rans_valid[p]) begin
          a_rd_answer_once :
          assert (rd_out[tag_rans_rob[p*ROB_W+:ROB_W]])
          else $error("read answer for rob %0d not in flight", tag_rans_rob[p*ROB_W+:ROB_W]);
          rd_out[tag_rans_rob[p*ROB_W+:ROB_W]] = 1'b0;
        end
        if (tag_wans_valid[p]) begin
          a_wr_answer_once :
          assert (wr_out[tag_wans_wdb[p*WDB_W+:WDB_W]])
          else $error("write answer for wdb %0d not in flight", tag_wans_wdb[p*WDB_W+:WDB_W]);
          wr_out[tag_wans_wdb[p*WDB_W+:WDB_W]] = 1'b0;
          if (tag_wans_kind[p*2+:2] != WANS_REFUSE) wr_open[tag_wans_wdb[p*WDB_W+:WDB_W]] = 1'b0;
          if (tag_wans_kind[p*2+:2] == WANS_PENDING) wr_pend[tag_wans_wdb[p*WDB_W+:WDB_W]] = 1'b1;
        end
      end
      if (msh_wdone_valid) begin
        a_wdone_pending :
        assert (wr_pend[msh_wdone_wdb[WDB_W-1:0]])
        else $error("write completion for wdb %0d with nothing merged", msh_wdone_wdb[WDB_W-1:0]);
        wr_pend[msh_wdone_wdb[WDB_W-1:0]] = 1'b0;
      end
      for (int p = 0; p < PIPES; p++) begin
        if (axs_rd_valid[p] && tag_rd_ready[p]) begin
          a_rd_issue_once :
          assert (!rd_out[axs_rd_rob[p*ROB_W+:ROB_W]])
          else $error("rob %0d issued twice", axs_rd_rob[p*ROB_W+:ROB_W]);
          rd_out[axs_rd_rob[p*ROB_W+:ROB_W]] = 1'b1;
        end
      end
      if (|(axs_wr_valid & tag_wr_ready)) begin
        a_wr_issue_once :
        assert (!wr_out[axs_wr_wdb[WDB_W-1:0]])
        else $error("wdb %0d issued twice", axs_wr_wdb[WDB_W-1:0]);
        wr_out[axs_wr_wdb[WDB_W-1:0]] = 1'b1;
        a_wr_index_owed :
        assert (!wr_pend[axs_wr_wdb[WDB_W-1:0]])
        else $error("wdb %0d issued while its merged write is owed", axs_wr_wdb[WDB_W-1:0]);
        for (int j = 0; j < WDBS; j++) begin
          a_wr_line_order :
          assert (!(wr_open[j] && j != int'(axs_wr_wdb[WDB_W-1:0]) &&
                    wr_la[j] == axs_wr_addr[LA_W-1:0] &&
                    wr_seq[j] < wr_seq[axs_wr_wdb[WDB_W-1:0]]))
          else $error("write to line %0h issued past an older one (wdb %0d)", wr_la[j], j);
        end
      end
      if (wr_make) begin
        wr_open[wr_make_slot[WDB_W-1:0]] = 1'b1;
        wr_la[wr_make_slot[WDB_W-1:0]]   = wr_make_la[LA_W-1:0];
        wr_pt[wr_make_slot[WDB_W-1:0]]   = wr_make_part;
        wr_seq[wr_make_slot[WDB_W-1:0]]  = seq;
        seq++;
      end
    end
  end

  // quota wait: the marked lines of each partition, registered once
  logic [PARTS-1:0] marked;
  logic [WDBS-1:0] wr_other_behind;
  always_comb begin
    marked = '0;
    for (int i = 0; i < ROBS; i++) if (rob_mark[i]) marked[rob_pt[i]] = 1'b1;
    for (int i = 0; i < WDBS; i++) if (wr_mark[i]) marked[wr_pt[i]] = 1'b1;
  end

  a_quota_wait_reg :
  assert property (@(posedge clk) disable iff (!rst_n) quota_wait == $past(marked));

  // lines that wait for an mshr of their own partition, for the promotion of its prefetches
  logic [PARTS-1:0] marked_mshr;
  always_comb begin
    marked_mshr = '0;
    for (int i = 0; i < ROBS; i++) if (rob_mark[i] && rob_pwake[i]) marked_mshr[rob_pt[i]] = 1'b1;
    for (int i = 0; i < WDBS; i++) if (wr_mark[i] && wr_pwake[i]) marked_mshr[wr_pt[i]] = 1'b1;
  end
  a_mshr_wait_reg :
  assert property (@(posedge clk) disable iff (!rst_n) mshr_wait == $past(marked_mshr));

  // no new line of a waiting partition is taken toward a pipe; a write made before the wait with
  // a younger write of another partition to its line waiting on it may go
  logic [WDBS-1:0] wr_early;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_early <= '0;
    end else begin
      for (int j = 0; j < WDBS; j++) begin
        if (wr_make && j == int'(wr_make_slot[WDB_W-1:0])) wr_early[j] <= !quota_wait[wr_make_part];
        else if (!quota_wait[wr_pt[j]]) wr_early[j] <= 1'b1;
      end
    end
  end

  always_comb begin
    for (int j = 0; j < WDBS; j++) begin
      wr_other_behind[j] = wr_open[j] && j != int'(wr_load_wdb[WDB_W-1:0]) &&
          wr_la[j] == wr_la[wr_load_wdb[WDB_W-1:0]] && wr_pt[j] != wr_pt[wr_load_wdb[WDB_W-1:0]] &&
          wr_seq[j] > wr_seq[wr_load_wdb[WDB_W-1:0]];
    end
  end

  a_hold_read :
  assert property (@(posedge clk) disable iff (!rst_n) rd_take && rd_new |-> !quota_wait[rd_take_part]);
  a_hold_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_load && wr_load_first |->
      !quota_wait[wr_pt[wr_load_wdb[WDB_W-1:0]]] || ((|wr_other_behind) && wr_early[wr_load_wdb[WDB_W-1:0]]));

  // entries and slots held per partition, against the design's counts and the limits of ENTRIES,
  // 0 as 1 and above the entries as all of them; a lowered limit releases nothing, so an
  // allocation is checked against the largest limit of the last four cycles
  int reads_held[PARTS];
  int writes_held[PARTS];
  int reads_limit[PARTS];
  int writes_limit[PARTS];
  int reads_limit_h[PARTS][4];
  int writes_limit_h[PARTS][4];
  always_comb begin
    for (int q = 0; q < PARTS; q++) begin
      reads_held[q] = 0;
      writes_held[q] = 0;
      reads_limit[q] = int'(entries[q*32+:8]);
      writes_limit[q] = int'(entries[q*32+16+:6]);
      if (reads_limit[q] == 0) reads_limit[q] = 1;
      if (reads_limit[q] > ROBS) reads_limit[q] = ROBS;
      if (writes_limit[q] == 0) writes_limit[q] = 1;
      if (writes_limit[q] > WDBS) writes_limit[q] = WDBS;
    end
    for (int i = 0; i < ROBS; i++) if (rob_valid[i]) reads_held[rob_pt[i]]++;
    for (int i = 0; i < WDBS; i++) if (wr_open[i] || wr_pend[i]) writes_held[wr_pt[i]]++;
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < PARTS; q++) begin
      for (int k = 3; k > 0; k--) begin
        reads_limit_h[q][k] <= reads_limit_h[q][k-1];
        writes_limit_h[q][k] <= writes_limit_h[q][k-1];
      end
      reads_limit_h[q][0] <= reads_limit[q];
      writes_limit_h[q][0] <= writes_limit[q];
    end
  end

  function automatic int recent_max(int now_value, int past[4]);
    int m = now_value;
    for (int k = 0; k < 4; k++) if (past[k] > m) m = past[k];
    return m;
  endfunction

  for (genvar q = 0; q < PART_N; q++) begin : g_held
    a_rob_held :
    assert property (@(posedge clk) disable iff (!rst_n) int'(rob_held[q*(ROB_W+1)+:ROB_W+1]) == reads_held[q]);
    a_wr_held :
    assert property (@(posedge clk) disable iff (!rst_n) int'(wr_held[q*(WDB_W+1)+:WDB_W+1]) == writes_held[q]);
  end
  a_rob_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_alloc |-> reads_held[rob_alloc_part] < recent_max(reads_limit[rob_alloc_part], reads_limit_h[rob_alloc_part]));
  a_wr_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_make |-> writes_held[wr_make_part] < recent_max(writes_limit[wr_make_part], writes_limit_h[wr_make_part]));

  // while a partition waits, at most as many of its lines commit as it held entries and slots
  // when the wait began, whichever quota marked them
  int wait_commits[PARTS];
  int wait_room[PARTS];
  logic [PARTS-1:0] waiting_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
      for (int q = 0; q < PARTS; q++) begin
        wait_commits[q] <= 0;
        wait_room[q] <= 0;
      end
    end else begin
      waiting_q <= quota_wait;
      for (int q = 0; q < PARTS; q++) begin
        int n;
        n = 0;
        for (int p = 0; p < PIPES; p++) begin
          if (tag_rans_valid[p] && tag_rans_kind[p*2+:2] != RANS_REFUSE &&
              rob_pt[tag_rans_rob[p*ROB_W+:ROB_W]] == q)
            n++;
          if (tag_wans_valid[p] && tag_wans_kind[p*2+:2] != WANS_REFUSE &&
              wr_pt[tag_wans_wdb[p*WDB_W+:WDB_W]] == q)
            n++;
        end
        if (!quota_wait[q]) begin
          wait_commits[q] <= 0;
        end else if (!waiting_q[q]) begin
          wait_commits[q] <= n;
          wait_room[q] <= reads_held[q] + writes_held[q];
        end else begin
          wait_commits[q] <= wait_commits[q] + n;
        end
      end
    end
  end

  for (genvar q = 0; q < PART_N; q++) begin : g_wait
    a_wait_commit_bound :
    assert property (@(posedge clk) disable iff (!rst_n) waiting_q[q] |-> wait_commits[q] <= wait_room[q]);
  end

  // a mark is set only by a refusal on the quota, cleared only by a commit, and kept only by a
  // live line
  logic [ROBS-1:0] rob_mark_q;
  logic [ROBS-1:0] rob_commit_q;
  logic [ROBS-1:0] rob_quota_q;
  logic [WDBS-1:0] wr_mark_q;
  logic [WDBS-1:0] wr_commit_q;
  logic [WDBS-1:0] wr_quota_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_mark_q <= '0;
      rob_commit_q <= '0;
      rob_quota_q <= '0;
      wr_mark_q <= '0;
      wr_commit_q <= '0;
      wr_quota_q <= '0;
    end else begin
      rob_mark_q <= rob_mark[ROBS-1:0];
      wr_mark_q <= wr_mark;
      rob_commit_q <= '0;
      rob_quota_q <= '0;
      wr_commit_q <= '0;
      wr_quota_q <= '0;
      for (int p = 0; p < PIPES; p++) begin
        if (tag_rans_valid[p] && tag_rans_kind[p*2+:2] != RANS_REFUSE)
          rob_commit_q[tag_rans_rob[p*ROB_W+:ROB_W]] <= 1'b1;
        if (tag_rans_valid[p] && tag_rans_kind[p*2+:2] == RANS_REFUSE && tag_rans_quota[p])
          rob_quota_q[tag_rans_rob[p*ROB_W+:ROB_W]] <= 1'b1;
        if (tag_wans_valid[p] && tag_wans_kind[p*2+:2] != WANS_REFUSE)
          wr_commit_q[tag_wans_wdb[p*WDB_W+:WDB_W]] <= 1'b1;
        if (tag_wans_valid[p] && tag_wans_kind[p*2+:2] == WANS_REFUSE && tag_wans_quota[p])
          wr_quota_q[tag_wans_wdb[p*WDB_W+:WDB_W]] <= 1'b1;
      end
    end
  end

  a_rob_mark_clear :
  assert property (@(posedge clk) disable iff (!rst_n) (rob_mark_q & ~rob_mark[ROBS-1:0] & ~rob_commit_q) == '0);
  a_rob_mark_set :
  assert property (@(posedge clk) disable iff (!rst_n) (rob_mark[ROBS-1:0] & ~rob_mark_q & ~rob_quota_q) == '0);
  a_rob_mark_live :
  assert property (@(posedge clk) disable iff (!rst_n) (rob_mark[ROBS-1:0] & ~rob_valid[ROBS-1:0]) == '0);
  a_wr_mark_clear :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_mark_q & ~wr_mark & ~wr_commit_q) == '0);
  a_wr_mark_set :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_mark & ~wr_mark_q & ~wr_quota_q) == '0);
  a_wr_mark_live :
  assert property (@(posedge clk) disable iff (!rst_n) (wr_mark & ~wr_open) == '0);

  // a quota wait that ends, a held read line sent once its partition is free, and one put back
  c_quota_wait_ended :
  cover property (@(posedge clk) disable iff (!rst_n) (|quota_wait) ##1 (quota_wait == '0));
  c_held_read_sent :
  cover property (@(posedge clk) disable iff (!rst_n) rd_take && rd_held_sent);
  c_held_read_put_back :
  cover property (@(posedge clk) disable iff (!rst_n) hold_cancel);
  // a mark made by WB_MAX, and a write made before a wait that goes for another partition's write
  c_wb_mark :
  cover property (@(posedge clk) disable iff (!rst_n)
      (tag_rans_valid[0] && tag_rans_quota[0] && !tag_rans_wake[WAKE_MSHR]) ||
      (tag_wans_valid[0] && tag_wans_quota[0] && !tag_wans_wake[WAKE_MSHR]) ||
      (tag_rans_valid[1] && tag_rans_quota[1] && !tag_rans_wake[WAKE_W+WAKE_MSHR]) ||
      (tag_wans_valid[1] && tag_wans_quota[1] && !tag_wans_wake[WAKE_W+WAKE_MSHR]));
  c_early_write_goes :
  cover property (@(posedge clk) disable iff (!rst_n)
      wr_load && wr_load_first && quota_wait[wr_pt[wr_load_wdb[WDB_W-1:0]]]);

  // A refusal on WB_MAX does not park when a WAKE_WBB event reached the slave in its commit cycle
  // or the cycle before. The room rises a cycle after its event, so the answer may have missed it,
  // and a line parked then waits for an event that may never come.
  logic [1:0] wbb_evt_q;
  logic [1:0] rob_wbb_due_q;
  logic [1:0] wr_wbb_due_q;
  logic [1:0] rob_prev_only_q;
  logic [1:0] wr_prev_only_q;
  logic [ROB_W-1:0] rob_wbb_idx_q[2];
  logic [WDB_W-1:0] wr_wbb_idx_q[2];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wbb_evt_q <= '0;
      rob_wbb_due_q <= '0;
      wr_wbb_due_q <= '0;
      rob_prev_only_q <= '0;
      wr_prev_only_q <= '0;
    end else begin
      wbb_evt_q <= {wbb_evt_q[0], wbb_free_evt};
      for (int p = 0; p < PIPES; p++) begin
        rob_wbb_due_q[p] <= tag_rans_valid[p] && tag_rans_kind[p*2+:2] == RANS_REFUSE && tag_rans_quota[p] &&
            tag_rans_wake[p*WAKE_W+WAKE_WBB] && (|wbb_evt_q);
        wr_wbb_due_q[p] <= tag_wans_valid[p] && tag_wans_kind[p*2+:2] == WANS_REFUSE && tag_wans_quota[p] &&
            tag_wans_wake[p*WAKE_W+WAKE_WBB] && (|wbb_evt_q);
        rob_prev_only_q[p] <= tag_rans_valid[p] && tag_rans_kind[p*2+:2] == RANS_REFUSE && tag_rans_quota[p] &&
            tag_rans_wake[p*WAKE_W+WAKE_WBB] && wbb_evt_q == 2'b10;
        wr_prev_only_q[p] <= tag_wans_valid[p] && tag_wans_kind[p*2+:2] == WANS_REFUSE && tag_wans_quota[p] &&
            tag_wans_wake[p*WAKE_W+WAKE_WBB] && wbb_evt_q == 2'b10;
        rob_wbb_idx_q[p] <= tag_rans_rob[p*ROB_W+:ROB_W];
        wr_wbb_idx_q[p] <= tag_wans_wdb[p*WDB_W+:WDB_W];
      end
    end
  end

  for (genvar p = 0; p < 2; p++) begin : g_wbb_answer
    a_rob_wbb_not_parked :
    assert property (@(posedge clk) disable iff (!rst_n)
        rob_wbb_due_q[p] |-> rob_state[rob_wbb_idx_q[p]] != rob_st_park)
    else $error("read refused on WB_MAX parked although a write-back event came in its commit cycle or the one before");
    a_wr_wbb_not_parked :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_wbb_due_q[p] |-> wr_state[wr_wbb_idx_q[p]] != wr_st_park)
    else $error("write refused on WB_MAX parked although a write-back event came in its commit cycle or the one before");
  end
  // a read and a write refusal met by an event of the cycle before their commit alone
  c_read_wbb_event_before_commit :
  cover property (@(posedge clk) disable iff (!rst_n) |rob_prev_only_q);
  c_write_wbb_event_before_commit :
  cover property (@(posedge clk) disable iff (!rst_n) |wr_prev_only_q);

  // data returns: with both buffer heads waiting and neither heading its id in the r turn partition,
  // or both doing so, hits and misses alternate
  wire ret_even = ret_dat_valid && ret_msh_valid && (ret_dat_first == ret_msh_first);
  logic ret_even_dat_q;
  logic ret_even_msh_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_even_dat_q <= 1'b0;
      ret_even_msh_q <= 1'b0;
    end else begin
      ret_even_dat_q <= ret_even && ret_dat_take;
      ret_even_msh_q <= ret_even && ret_msh_take;
    end
  end

  a_ret_alternate :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_even |-> !(ret_even_dat_q && ret_dat_take) && !(ret_even_msh_q && ret_msh_take))
  else $error("data return source taken twice in a row while the other waited");

  // R loads: every line once, after its commit answer, from the data RAM or from a buffer head,
  // and a head that leaves its buffer without the write port goes to R in that cycle
  a_r_load_once :
  assert property (@(posedge clk) disable iff (!rst_n) r_load |-> !rob_sent[r_load_idx[ROB_W-1:0]])
  else $error("rob %0d loaded into r twice", r_load_idx);
  a_r_load_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_load |-> rob_valid[r_load_idx[ROB_W-1:0]] && rob_acc[r_load_idx[ROB_W-1:0]]);
  a_r_bypass_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_load && !r_load_ram |->
      (ret_dat_valid && ret_dat_idx == r_load_idx) || (ret_msh_valid && ret_msh_idx == r_load_idx));
  a_dat_left_to_r :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_dat_valid && ret_dat_pop && !ret_dat_take |-> r_load && !r_load_ram && r_load_idx == ret_dat_idx)
  else $error("hit return left its buffer with neither a data RAM write nor an R load");
  a_msh_left_to_r :
  assert property (@(posedge clk) disable iff (!rst_n)
      ret_msh_valid && ret_msh_pop && !ret_msh_take |-> r_load && !r_load_ram && r_load_idx == ret_msh_idx)
  else $error("miss return left its buffer with neither a data RAM write nor an R load");

  // successor of the line in R, against a predecessor index kept per entry
  logic [ROB_W-1:0] rob_pred_q[ROB_N];
  logic [ROB_W-1:0] alloc_pred;
  logic [ROB_N-1:0] succ_expect;

  always_comb begin
    alloc_pred = '0;
    for (int i = 0; i < ROBS; i++) begin
      if (rob_tail_hit[i]) alloc_pred = alloc_pred | ROB_W'(i);
    end
    succ_expect = '0;
    for (int i = 0; i < ROBS; i++) begin
      succ_expect[i] = rob_predv[i] && rob_pred_q[i] == rob_release_idx[ROB_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (rob_alloc) rob_pred_q[rob_alloc_idx[ROB_W-1:0]] <= alloc_pred;
  end

  a_r_succ :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_active |-> succ_expect == (ROB_N'(r_succ_valid) << r_succ_idx[ROB_W-1:0]))
  else $error("successor of rob %0d held as %0d (valid %0b)", rob_release_idx, r_succ_idx, r_succ_valid);

  // the same-id tail found through the split slots' match vectors, against a compare of every
  // entry, of the line in R and of both return heads with the allocated id
  logic [255:0] tail_expect;
  logic [11:0] alloc_slot_id;
  always_comb begin
    tail_expect = '0;
    for (int i = 0; i < ROBS; i++) begin
      tail_expect[i] = rob_valid[i] && rob_tail[i] && rob_id[i] == rob_alloc_id &&
          !(rob_release && rob_release_idx == 8'(i));
    end
    alloc_slot_id = '0;
    for (int s = 0; s < SLOT_N; s++) begin
      if (rob_alloc_slot[s]) alloc_slot_id = alloc_slot_id | rob_slot_ids[s*12+:12];
    end
  end

  a_alloc_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_alloc |-> $onehot(rob_alloc_slot) && alloc_slot_id == rob_alloc_id)
  else $error("allocation of id %0h from slots %b", rob_alloc_id, rob_alloc_slot);
  // a slot's id changes only when it takes a burst, which the match flops of the reorder buffer
  // rely on
  logic [SLOT_N*12-1:0] slot_ids_q;
  logic [SLOT_N*12-1:0] slot_load_bits;
  always_ff @(posedge clk) begin
    slot_ids_q <= rob_slot_ids;
    for (int s = 0; s < SLOT_N; s++) slot_load_bits[s*12+:12] <= {12{rob_slot_load[s]}};
  end

  a_slot_ids_kept :
  assert property (@(posedge clk) disable iff (!rst_n) ((rob_slot_ids ^ slot_ids_q) & ~slot_load_bits) == '0)
  else $error("split slot ids changed without a burst: %h to %h", slot_ids_q, rob_slot_ids);
  a_rob_tail_hit :
  assert property (@(posedge clk) disable iff (!rst_n) rob_alloc |-> rob_tail_hit == tail_expect)
  else $error("same-id tail of id %0h taken as %h, expected %h", rob_alloc_id, rob_tail_hit, tail_expect);
  a_rob_r_tail_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_alloc |-> rob_r_tail_hit == (!r_succ_valid && rob_r_id == rob_alloc_id));
  a_rob_dat_tail_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_alloc && ret_dat_valid |->
      rob_dat_tail_hit == (rob_tail[ret_dat_idx] && rob_id[ret_dat_idx[ROB_W-1:0]] == rob_alloc_id))
  else $error("same-id tail of id %0h at the hit head %0d taken as %0b", rob_alloc_id, ret_dat_idx, rob_dat_tail_hit);
  a_rob_msh_tail_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_alloc && ret_msh_valid |->
      rob_msh_tail_hit == (rob_tail[ret_msh_idx] && rob_id[ret_msh_idx[ROB_W-1:0]] == rob_alloc_id))
  else $error("same-id tail of id %0h at the miss head %0d taken as %0b", rob_alloc_id, ret_msh_idx, rob_msh_tail_hit);

  // while a partition is dominant, R loads a line of it only when no line of another partition
  // is ready in the data RAM or can go to R from a receive buffer head
  logic light_ready;
  always_comb begin
    light_ready = (ret_dat_ok && rob_pt[ret_dat_idx[ROB_W-1:0]] != dom_part) ||
        (ret_msh_ok && rob_pt[ret_msh_idx[ROB_W-1:0]] != dom_part);
    for (int i = 0; i < ROBS; i++) if (r_ready[i] && rob_pt[i] != dom_part) light_ready = 1'b1;
  end
  a_r_dominant_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_load && dom_valid && rob_pt[r_load_idx[ROB_W-1:0]] == dom_part |-> !light_ready)
  else $error("r loaded a line of dominant partition %0d ahead of another partition's", dom_part);

  // a partition that holds no entry is not dominant
  a_dominant_held :
  assert property (@(posedge clk) disable iff (!rst_n) dom_valid && reads_held[dom_part] == 0 |=> !dom_valid)
  else $error("partition %0d stayed dominant with no entry", $past(dom_part));

endmodule

bind fl_axs fl_axs_chk #(
    .BUILD(BUILD),
    .PART_BITS(PART_W),
    .PART_N(PARTS),
    .WDB_N(WDBS),
    .ROB_N(ROBS),
    .SLOT_N(SPLIT_BURSTS)
) u_axs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .mnt_ready(mnt_ready),
    .s_awvalid(s_awvalid),
    .s_awready(s_awready),
    .s_awid(s_awid),
    .s_awaddr(64'(s_awaddr)),
    .s_awlen(s_awlen),
    .s_awsize(s_awsize),
    .s_awburst(s_awburst),
    .s_wvalid(s_wvalid),
    .s_wready(s_wready),
    .s_wdata(s_wdata),
    .s_wstrb(s_wstrb),
    .s_wlast(s_wlast),
    .s_bvalid(s_bvalid),
    .s_bready(s_bready),
    .s_bid(s_bid),
    .s_bresp(s_bresp),
    .s_arvalid(s_arvalid),
    .s_arready(s_arready),
    .s_arid(s_arid),
    .s_araddr(64'(s_araddr)),
    .s_arlen(s_arlen),
    .s_arsize(s_arsize),
    .s_arburst(s_arburst),
    .s_rvalid(s_rvalid),
    .s_rready(s_rready),
    .s_rid(s_rid),
    .s_rdata(s_rdata),
    .s_rresp(s_rresp),
    .s_rlast(s_rlast),
    .axs_rd_valid(axs_rd_valid),
    .tag_rd_ready(tag_rd_ready),
    .axs_rd_rob(16'(axs_rd_rob)),
    .axs_rd_addr(128'(axs_rd_addr)),
    .rd_offer_take(u_rsplit.new_take),
    .rd_spare_full(u_rsplit.spare_full),
    .rd_retry_fire(u_rsplit.retry_fire),
    .rd_split_ranked(u_rsplit.split_take && !u_rsplit.sel_err),
    .rd_split_room(u_rsplit.pipe_room[u_rsplit.sel_pipe]),
    .axs_wr_valid(axs_wr_valid),
    .tag_wr_ready(tag_wr_ready),
    .axs_wr_addr(64'(axs_wr_addr)),
    .axs_wr_wdb(8'(axs_wr_wdb)),
    .tag_rans_valid(tag_rans_valid),
    .tag_rans_rob(16'(tag_rans_rob)),
    .tag_wans_valid(tag_wans_valid),
    .tag_wans_wdb(16'(tag_wans_wdb)),
    .tag_wans_kind(tag_wans_kind),
    .msh_wdone_valid(msh_wdone_valid),
    .msh_wdone_wdb(8'(msh_wdone_wdb)),
    .rob_valid(256'(u_rob.ent_valid)),
    .rob_alloc(u_rob.alloc_fire),
    .rob_alloc_idx(8'(u_rob.pre_idx_q)),
    .rob_alloc_id(u_rob.alloc_id),
    .rob_release(u_rob.r_done),
    .rob_release_idx(8'(u_rob.r_idx_q)),
    .wr_make(u_wr.mk_fire),
    .wr_make_slot(8'(u_wr.mk_slot)),
    .wr_make_la(64'(u_wr.w_la)),
    .axs_rd_part(axs_rd_part),
    .axs_wr_part(axs_wr_part),
    .axs_wr_full(axs_wr_full),
    .tag_rans_kind(tag_rans_kind),
    .tag_rans_quota(tag_rans_quota),
    .tag_wans_quota(tag_wans_quota),
    .quota_wait(axs_quota_wait),
    .rd_new(!u_rsplit.retry_go || u_rob.hold_new_q),
    .rd_held_sent(u_rsplit.retry_go && u_rob.hold_new_q),
    .hold_cancel(u_rob.hold_cancel),
    .rob_pwake(256'(u_rob.ent_pwake)),
    .wr_pwake(u_wr.sl_pwake),
    .mshr_wait(axs_mshr_wait),
    .rd_take(u_rsplit.rd_accept),
    .rd_take_part(u_rsplit.new_part),
    .wr_load(u_wr.iss_valid),
    .wr_load_wdb(8'(u_wr.iss_idx)),
    .wr_load_first(!u_wr.sl_sent[u_wr.iss_idx]),
    .entries(csr_part_entries),
    .rob_held(512'(u_rob.rob_count_q)),
    .wr_held(512'(u_wr.wr_count_q)),
    .tag_rans_wake(tag_rans_wake),
    .tag_wans_wake(tag_wans_wake),
    .rob_alloc_part(u_rob.alloc_part),
    .wr_make_part(u_wr.mk_part),
    .rob_mark(256'(u_rob.ent_mark)),
    .wr_mark(u_wr.sl_mark),
    .ret_dat_valid(u_rob.dret_valid),
    .ret_msh_valid(u_rob.mret_valid),
    .ret_dat_first(u_rob.dat_first),
    .ret_msh_first(u_rob.msh_first),
    .ret_dat_take(u_rob.ret_dat),
    .ret_msh_take(u_rob.ret_msh),
    .wbb_free_evt(wbb_free_evt),
    .rob_state(u_rob.ent_state),
    .wr_state(u_wr.sl_state),
    .rob_st_park(u_rob.ST_PARK),
    .wr_st_park(u_wr.ST_PARK),
    .r_load(u_rob.r_load),
    .r_load_idx(8'(u_rob.r_load_idx)),
    .r_load_ram(u_rob.r_grant_ram),
    .rob_sent(256'(u_rob.ent_sent)),
    .rob_acc(256'(u_rob.ent_acc)),
    .ret_dat_idx(8'(u_rob.dret_rob)),
    .ret_msh_idx(8'(u_rob.mret_rob)),
    .ret_dat_pop(u_rob.dret_take),
    .ret_msh_pop(u_rob.mret_take),
    .dom_valid(u_rob.dom_q),
    .dom_part(u_rob.dom_part_q),
    .r_ready(256'(u_rob.r_cand)),
    .ret_dat_ok(u_rob.dat_ok),
    .ret_msh_ok(u_rob.msh_ok),
    .rob_predv(256'(u_rob.ent_predv)),
    .rob_tail_hit(256'(u_rob.tail_hit)),
    .rob_tail(256'(u_rob.ent_tail)),
    .rob_id(u_rob.ent_id),
    .rob_alloc_slot(u_rob.alloc_slot),
    .rob_slot_ids(u_rob.slot_ids),
    .rob_slot_load(u_rob.slot_load),
    .rob_r_id(u_rob.r_id_q),
    .rob_r_tail_hit(u_rob.r_tail_hit),
    .rob_dat_tail_hit(u_rob.dat_tail_hit),
    .rob_msh_tail_hit(u_rob.msh_tail_hit),
    .r_active(u_rob.r_active_q),
    .r_succ_valid(u_rob.r_succ_valid_q),
    .r_succ_idx(8'(u_rob.r_succ_idx_q))
);
