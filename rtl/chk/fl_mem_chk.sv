module fl_mem_chk #(
    parameter integer BUILD = 0
) (
    clk,
    rst_n,
    m_awvalid,
    m_awready,
    m_awid,
    m_awaddr,
    m_wvalid,
    m_wready,
    m_wdata,
    m_wstrb,
    m_bvalid,
    m_bid,
    m_arvalid,
    m_arready,
    m_arid,
    m_araddr,
    m_rvalid,
    m_rready,
    m_rid,
    m_rdata,
    m_rresp,
    mem_mrsp_valid,
    msh_mrsp_ready,
    mem_mrsp_idx,
    mem_mrsp_data,
    mem_mrsp_resp,
    msh_mrd_valid,
    mem_mrd_ready,
    msh_mrd_addr,
    wbb_mwr_valid,
    mem_mwr_ready,
    wbb_mwr_addr,
    mem_snap_busy,
    mem_wb_done,
    wbb_mwr_charged,
    wbb_mwr_snap,
    mnt_snap,
    trk_valid_q,
    trk_addr_flat,
    wr_go,
    in_head_addr,
    in_valid_q,
    in_addr_q,
    in_count_q,
    rd_go,
    pick_addr,
    head_pick,
    held_pick,
    head_go,
    rd_head_demand,
    held_go,
    held_demand_q,
    held_valid_q
);
  `include "fl_params.vh"

  input logic clk;
  input logic rst_n;
  input logic m_awvalid;
  input logic m_awready;
  input logic [MEM_ID_W-1:0] m_awid;
  input logic [PA_W-1:0] m_awaddr;
  input logic m_wvalid;
  input logic m_wready;
  input logic [DATA_W-1:0] m_wdata;
  input logic [STRB_W-1:0] m_wstrb;
  input logic m_bvalid;
  input logic [MEM_ID_W-1:0] m_bid;
  input logic m_arvalid;
  input logic m_arready;
  input logic [MEM_ID_W-1:0] m_arid;
  input logic [PA_W-1:0] m_araddr;
  input logic m_rvalid;
  input logic m_rready;
  input logic [MEM_ID_W-1:0] m_rid;
  input logic [DATA_W-1:0] m_rdata;
  input logic [1:0] m_rresp;
  input logic mem_mrsp_valid;
  input logic msh_mrsp_ready;
  input logic [MSHR_W-1:0] mem_mrsp_idx;
  input logic [DATA_W-1:0] mem_mrsp_data;
  input logic [1:0] mem_mrsp_resp;
  input logic msh_mrd_valid;
  input logic mem_mrd_ready;
  input logic [LA_W-1:0] msh_mrd_addr;
  input logic wbb_mwr_valid;
  input logic mem_mwr_ready;
  input logic [LA_W-1:0] wbb_mwr_addr;
  input logic mem_snap_busy;
  input logic mem_wb_done;
  input logic wbb_mwr_charged;
  input logic wbb_mwr_snap;
  input logic mnt_snap;
  input logic [MWRS-1:0] trk_valid_q;
  input logic [MWRS*LA_W-1:0] trk_addr_flat;
  input logic wr_go;
  input logic [LA_W-1:0] in_head_addr;
  input logic [1:0] in_valid_q;
  input logic [LA_W-1:0] in_addr_q[2];
  input logic [1:0] in_count_q;
  input logic rd_go;
  input logic [LA_W-1:0] pick_addr;
  input logic head_pick;
  input logic [1:0] held_pick;
  input logic head_go;
  input logic rd_head_demand;
  input logic [1:0] held_go;
  input logic [1:0] held_demand_q;
  input logic [1:0] held_valid_q;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // axi handshakes hold until taken
  a_aw_stable :
  assert property (m_awvalid && !m_awready |=> m_awvalid && $stable(m_awid) && $stable(m_awaddr));
  a_w_stable :
  assert property (m_wvalid && !m_wready |=> m_wvalid && $stable(m_wdata) && $stable(m_wstrb));
  a_ar_stable :
  assert property (m_arvalid && !m_arready |=> m_arvalid && $stable(m_arid) && $stable(m_araddr));
  a_r_stable :
  assert property (m_rvalid && !m_rready |=> m_rvalid && $stable(
      m_rid
  ) && $stable(
      m_rdata
  ) && $stable(
      m_rresp
  ));
  a_mrsp_stable :
  assert property (mem_mrsp_valid && !msh_mrsp_ready |=> mem_mrsp_valid && $stable(
      mem_mrsp_idx
  ) && $stable(
      mem_mrsp_data
  ) && $stable(
      mem_mrsp_resp
  ));

  // tracker: distinct lines, count matches writes between acceptance and response
  function automatic logic tracker_duplicate(input logic [MWRS-1:0] valid,
                                             input logic [MWRS*LA_W-1:0] addr);
    tracker_duplicate = 1'b0;
    for (int i = 0; i < MWRS; i++) begin
      for (int j = i + 1; j < MWRS; j++) begin
        if (valid[i] && valid[j] && addr[i*LA_W+:LA_W] == addr[j*LA_W+:LA_W])
          tracker_duplicate = 1'b1;
      end
    end
  endfunction

  function automatic logic tracker_holds(
      input logic [MWRS-1:0] valid, input logic [MWRS*LA_W-1:0] addr, input logic [LA_W-1:0] line);
    tracker_holds = 1'b0;
    for (int i = 0; i < MWRS; i++) begin
      if (valid[i] && addr[i*LA_W+:LA_W] == line) tracker_holds = 1'b1;
    end
  endfunction

  a_one_write_per_line :
  assert property (!tracker_duplicate(trk_valid_q, trk_addr_flat));
  // per write in the intake, in order, then per line in the tracker: charged to a partition,
  // flagged by the maintenance snapshot
  bit intake_charged[$];
  bit intake_flagged[$];
  bit charged_of[logic [LA_W-1:0]];
  bit flagged_of[logic [LA_W-1:0]];
  logic [LA_W-1:0] b_line;
  logic done_expect_q;
  logic flagged_open_q;

  assign b_line = trk_addr_flat[m_bid[MWR_W-1:0]*LA_W+:LA_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      charged_of.delete();
      flagged_of.delete();
      intake_charged.delete();
      intake_flagged.delete();
      done_expect_q  <= 1'b0;
      flagged_open_q <= 1'b0;
    end else begin
      done_expect_q <= m_bvalid && charged_of.exists(b_line) && charged_of[b_line];
      if (m_bvalid) begin
        charged_of.delete(b_line);
        flagged_of.delete(b_line);
      end
      if (mnt_snap) begin
        foreach (flagged_of[line]) flagged_of[line] = 1'b1;
        foreach (intake_flagged[i]) intake_flagged[i] = 1'b1;
      end
      if (wr_go && intake_charged.size() > 0) begin
        charged_of[in_head_addr] = intake_charged.pop_front();
        flagged_of[in_head_addr] = intake_flagged.pop_front();
      end
      if (wbb_mwr_valid && mem_mwr_ready) begin
        intake_charged.push_back(wbb_mwr_charged);
        intake_flagged.push_back(wbb_mwr_snap | mnt_snap);
      end
      flagged_open_q <= 1'b0;
      foreach (flagged_of[line]) if (flagged_of[line]) flagged_open_q <= 1'b1;
      foreach (intake_flagged[i]) if (intake_flagged[i]) flagged_open_q <= 1'b1;
    end
  end

  a_snap_busy :
  assert property (mem_snap_busy == flagged_open_q);
  a_done_charged :
  assert property (mem_wb_done == done_expect_q);

  int unsigned writes_open;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) writes_open <= 0;
    else writes_open <= writes_open + (wbb_mwr_valid && mem_mwr_ready) - m_bvalid;
  end
  a_tracker_count :
  assert property ($countones(trk_valid_q) + in_count_q == writes_open && $countones(trk_valid_q) <= MWRS);
  a_intake_count :
  assert property ($countones(in_valid_q) == in_count_q && in_count_q <= 2);
  a_intake_room :
  assert property (wbb_mwr_valid && mem_mwr_ready |-> in_count_q < 2);

  // reads held behind a taken write of the same line, writes sent in line order
  a_read_hold :
  assert property (rd_go |-> !tracker_holds(
      trk_valid_q, trk_addr_flat, pick_addr
  ) && !(in_valid_q[0] && in_addr_q[0] == pick_addr) && !(in_valid_q[1] && in_addr_q[1] == pick_addr));
  a_write_hold :
  assert property (wr_go |-> !tracker_holds(trk_valid_q, trk_addr_flat, in_head_addr));
  a_no_same_cycle_line :
  assert property (!(rd_go && wbb_mwr_valid && mem_mwr_ready && pick_addr == wbb_mwr_addr));

  wire pick_demand = head_pick ? rd_head_demand : |(held_pick & held_demand_q);

  // a prefetch read goes only when no demand read can, and a sendable read is never left idle
  a_read_demand_first :
  assert property (rd_go && !pick_demand |-> !(head_go && rd_head_demand) && !(|(held_go & held_demand_q)));
  a_read_no_idle :
  assert property ((head_go || |held_go) && (!m_arvalid || m_arready) |-> rd_go);

  // ids: a read id is reused only after its response, a b answers a live write
  logic [(1<<MEM_ID_W)-1:0] rd_open;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rd_open <= '0;
    else begin
      if (m_arvalid && m_arready) rd_open[m_arid] <= 1'b1;
      if (m_rvalid && m_rready) rd_open[m_rid] <= 1'b0;
    end
  end
  a_arid_unique :
  assert property (m_arvalid && m_arready |-> !rd_open[m_arid]);
  a_rid_known :
  assert property (m_rvalid && m_rready |-> rd_open[m_rid]);
  a_bid_known :
  assert property (m_bvalid |-> m_bid < MWRS && trk_valid_q[m_bid[MWR_W-1:0]]);
  a_awid_free :
  assert property (m_awvalid |-> m_awid < MWRS);
endmodule

bind fl_mem fl_mem_chk #(
    .BUILD(BUILD)
) u_fl_mem_chk (
    .clk(clk),
    .rst_n(rst_n),
    .m_awvalid(m_awvalid),
    .m_awready(m_awready),
    .m_awid(m_awid),
    .m_awaddr(m_awaddr),
    .m_wvalid(m_wvalid),
    .m_wready(m_wready),
    .m_wdata(m_wdata),
    .m_wstrb(m_wstrb),
    .m_bvalid(m_bvalid),
    .m_bid(m_bid),
    .m_arvalid(m_arvalid),
    .m_arready(m_arready),
    .m_arid(m_arid),
    .m_araddr(m_araddr),
    .m_rvalid(m_rvalid),
    .m_rready(m_rready),
    .m_rid(m_rid),
    .m_rdata(m_rdata),
    .m_rresp(m_rresp),
    .mem_mrsp_valid(mem_mrsp_valid),
    .msh_mrsp_ready(msh_mrsp_ready),
    .mem_mrsp_idx(mem_mrsp_idx),
    .mem_mrsp_data(mem_mrsp_data),
    .mem_mrsp_resp(mem_mrsp_resp),
    .msh_mrd_valid(msh_mrd_valid),
    .mem_mrd_ready(mem_mrd_ready),
    .msh_mrd_addr(msh_mrd_addr),
    .wbb_mwr_valid(wbb_mwr_valid),
    .mem_mwr_ready(mem_mwr_ready),
    .wbb_mwr_addr(wbb_mwr_addr),
    .mem_snap_busy(mem_snap_busy),
    .mem_wb_done(mem_wb_done),
    .wbb_mwr_charged(wbb_mwr_charged),
    .wbb_mwr_snap(wbb_mwr_snap),
    .mnt_snap(mnt_snap),
    .trk_valid_q(trk_valid_q),
    .trk_addr_flat(trk_addr_q),
    .wr_go(wr_go),
    .in_head_addr(in_head_addr),
    .in_valid_q(in_valid_q),
    .in_addr_q(in_addr_q),
    .in_count_q(in_count_q),
    .rd_go(rd_go),
    .pick_addr(pick_addr),
    .head_pick(head_pick),
    .held_pick(held_pick),
    .head_go(head_go),
    .rd_head_demand(rd_head_demand),
    .held_go(held_go),
    .held_demand_q(held_demand_q),
    .held_valid_q(held_valid_q)
);
