module fl_axs_chk #(
    parameter integer BUILD = 0,
    parameter integer PART_BITS = 4,
    parameter integer PART_N = 16,
    parameter integer WDB_N = 32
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
    input logic [7:0] axs_rd_rob,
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
    input logic [PART_BITS-1:0] axs_rd_part,
    input logic [PART_BITS-1:0] axs_wr_part,
    input logic axs_wr_full,
    input logic [3:0] tag_rans_kind,
    input logic [1:0] tag_rans_quota,
    input logic [1:0] tag_wans_quota,
    input logic [PART_N-1:0] quota_wait,
    input logic rd_new,
    input logic rd_held_sent,
    input logic hold_cancel,
    input logic wr_first,
    input logic [PART_BITS-1:0] rob_alloc_part,
    input logic [PART_BITS-1:0] wr_make_part,
    input logic [255:0] rob_mark,
    input logic [WDB_N-1:0] wr_mark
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
  a_rd_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(axs_rd_valid));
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
      if (|(axs_rd_valid & tag_rd_ready)) begin
        a_rd_issue_once :
        assert (!rd_out[axs_rd_rob[ROB_W-1:0]])
        else $error("rob %0d issued twice", axs_rd_rob[ROB_W-1:0]);
        rd_out[axs_rd_rob[ROB_W-1:0]] = 1'b1;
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

  // no new line of a waiting partition enters a pipe; a full-line write needs no mshr, and a
  // write with a younger write of another partition to its line waiting on it may go
  always_comb begin
    for (int j = 0; j < WDBS; j++) begin
      wr_other_behind[j] = wr_open[j] && j != int'(axs_wr_wdb[WDB_W-1:0]) &&
          wr_la[j] == axs_wr_addr[LA_W-1:0] && wr_pt[j] != axs_wr_part;
    end
  end

  a_hold_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|(axs_rd_valid & tag_rd_ready)) && rd_new |-> !quota_wait[axs_rd_part]);
  a_hold_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|(axs_wr_valid & tag_wr_ready)) && wr_first && !axs_wr_full |->
      !quota_wait[axs_wr_part] || (|wr_other_behind));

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
  cover property (@(posedge clk) disable iff (!rst_n) (|(axs_rd_valid & tag_rd_ready)) && rd_held_sent);
  c_held_read_put_back :
  cover property (@(posedge clk) disable iff (!rst_n) hold_cancel);

endmodule

bind fl_axs fl_axs_chk #(
    .BUILD(BUILD),
    .PART_BITS(PART_W),
    .PART_N(PARTS),
    .WDB_N(WDBS)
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
    .axs_rd_rob(8'(axs_rd_rob)),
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
    .wr_first(!u_wr.sl_sent[axs_wr_wdb]),
    .rob_alloc_part(u_rob.alloc_part),
    .wr_make_part(u_wr.mk_part),
    .rob_mark(256'(u_rob.ent_mark)),
    .wr_mark(u_wr.sl_mark)
);
