module fl_slice_prop #(
    parameter integer BUILD = 0
) (
    clk,
    rst_n,
    s_awvalid,
    s_awready,
    s_awid,
    s_awaddr,
    s_awlen,
    s_awsize,
    s_awburst,
    s_awlock,
    s_awuser,
    s_wvalid,
    s_wready,
    s_wdata,
    s_wstrb,
    s_wlast,
    s_bvalid,
    s_bready,
    s_bid,
    s_bresp,
    s_arvalid,
    s_arready,
    s_arid,
    s_araddr,
    s_arlen,
    s_arsize,
    s_arburst,
    s_arlock,
    s_aruser,
    s_rvalid,
    s_rready,
    s_rid,
    s_rresp,
    s_rlast,
    m_awvalid,
    m_awready,
    m_awid,
    m_awaddr,
    m_wvalid,
    m_wready,
    m_wlast,
    m_bvalid,
    m_bready,
    m_bid,
    m_bresp,
    m_arvalid,
    m_arready,
    m_arid,
    m_arlen,
    m_rvalid,
    m_rready,
    m_rid,
    m_rdata,
    m_rresp,
    m_rlast,
    top_reg_wr,
    top_reg_rd,
    top_reg_addr,
    top_reg_wdata,
    top_reg_strb,
    tag_init_done,
    qos_way_mask,
    tag_mon_valid,
    tag_mon_src,
    tag_mon_out,
    tag_mon_addr,
    tag_mon_set,
    tag_mon_part,
    tag_mon_way,
    tag_bcmd_op,
    tag_bcmd_addr,
    tag_bcmd_mnt,
    tag_bcmd_fire,
    mnt_range,
    msh_live,
    msh_noalloc,
    msh_written,
    msh_addr,
    msh_free_cnt,
    tag_mcmd_valid,
    tag_mcmd_op,
    tag_mcmd_addr,
    tag_mcmd_fire,
    tag_mcmd_tgt,
    tag_mcmd_rob,
    tag_mcmd_wdb,
    msh_write_idx,
    msh_rret_valid,
    axs_mret_ready,
    msh_rret_rob,
    msh_wdone_valid,
    msh_wdone_wdb,
    msh_ans_finish,
    msh_ans_idx,
    wbb_live,
    wbb_addr,
    trk_valid,
    trk_addr,
    mwr_valid,
    mwr_addr,
    tag_ram_row,
    rs_ram_row,
    twb_valid,
    twb_older,
    twb_set,
    twb_data,
    thr_level,
    thr_restart,
    thr_close,
    thr_div_write,
    thr_div_part,
    rd_arb_ready,
    probe_ready,
    other_urgent,
    rd_head_valid,
    rd_grant,
    s5_hold,
    fupd_wait
);
  `include "fl_params.vh"
  `include "fl_defs.vh"
  `include "fl_regs.vh"

  localparam integer ROW_W = WAYS * TCODE_W;
  localparam integer TP_VALID = TENT_W - 1;
  localparam integer TP_DIRTY = TENT_W - 2;
  localparam integer TP_RETAINED = TENT_W - 3;
  localparam integer MEM_IDS = 8;
  localparam integer RD_DEPTH = 4;
  localparam integer AW_DEPTH = 2;
  localparam integer READY_BOUND = 3;
  localparam integer GRANT_BOUND = 9;


  input logic clk;
  input logic rst_n;
  input logic s_awvalid;
  input logic s_awready;
  input logic [AXI_ID_W-1:0] s_awid;
  input logic [PA_W-1:0] s_awaddr;
  input logic [7:0] s_awlen;
  input logic [2:0] s_awsize;
  input logic [1:0] s_awburst;
  input logic s_awlock;
  input logic [AXI_USER_W-1:0] s_awuser;
  input logic s_wvalid;
  input logic s_wready;
  input logic [DATA_W-1:0] s_wdata;
  input logic [STRB_W-1:0] s_wstrb;
  input logic s_wlast;
  input logic s_bvalid;
  input logic s_bready;
  input logic [AXI_ID_W-1:0] s_bid;
  input logic [1:0] s_bresp;
  input logic s_arvalid;
  input logic s_arready;
  input logic [AXI_ID_W-1:0] s_arid;
  input logic [PA_W-1:0] s_araddr;
  input logic [7:0] s_arlen;
  input logic [2:0] s_arsize;
  input logic [1:0] s_arburst;
  input logic s_arlock;
  input logic [AXI_USER_W-1:0] s_aruser;
  input logic s_rvalid;
  input logic s_rready;
  input logic [AXI_ID_W-1:0] s_rid;
  input logic [1:0] s_rresp;
  input logic s_rlast;
  input logic m_awvalid;
  input logic m_awready;
  input logic [MEM_ID_W-1:0] m_awid;
  input logic [PA_W-1:0] m_awaddr;
  input logic m_wvalid;
  input logic m_wready;
  input logic m_wlast;
  input logic m_bvalid;
  input logic m_bready;
  input logic [MEM_ID_W-1:0] m_bid;
  input logic [1:0] m_bresp;
  input logic m_arvalid;
  input logic m_arready;
  input logic [MEM_ID_W-1:0] m_arid;
  input logic [7:0] m_arlen;
  input logic m_rvalid;
  input logic m_rready;
  input logic [MEM_ID_W-1:0] m_rid;
  input logic [DATA_W-1:0] m_rdata;
  input logic [1:0] m_rresp;
  input logic m_rlast;
  input logic top_reg_wr;
  input logic top_reg_rd;
  input logic [APB_ADDR_W-1:0] top_reg_addr;
  input logic [REG_W-1:0] top_reg_wdata;
  input logic [3:0] top_reg_strb;
  input logic [PIPES-1:0] tag_init_done;
  input logic [PARTS*WAYS-1:0] qos_way_mask;
  input logic [PIPES-1:0] tag_mon_valid;
  input logic [PIPES*MSRC_W-1:0] tag_mon_src;
  input logic [PIPES*MOUT_W-1:0] tag_mon_out;
  input logic [PIPES*LA_W-1:0] tag_mon_addr;
  input logic [PIPES*SET_W-1:0] tag_mon_set;
  input logic [PIPES*PART_W-1:0] tag_mon_part;
  input logic [PIPES*WAY_W-1:0] tag_mon_way;
  input logic [PIPES*BCMD_W-1:0] tag_bcmd_op;
  input logic [PIPES*LA_W-1:0] tag_bcmd_addr;
  input logic [PIPES-1:0] tag_bcmd_mnt;
  input logic [PIPES-1:0] tag_bcmd_fire;
  input logic mnt_range;
  input logic [MSHRS-1:0] msh_live;
  input logic [MSHRS-1:0] msh_noalloc;
  input logic [MSHRS-1:0] msh_written;
  input logic [LA_W-1:0] msh_addr[MSHRS];
  input logic [MSHR_CNT_W-1:0] msh_free_cnt;
  input logic [PIPES-1:0] tag_mcmd_valid;
  input logic [PIPES*MCMD_W-1:0] tag_mcmd_op;
  input logic [PIPES*LA_W-1:0] tag_mcmd_addr;
  input logic [PIPES-1:0] tag_mcmd_fire;
  input logic [PIPES*TGT_KIND_W-1:0] tag_mcmd_tgt;
  input logic [PIPES*ROB_W-1:0] tag_mcmd_rob;
  input logic [PIPES*WDB_W-1:0] tag_mcmd_wdb;
  input logic [PIPES*MSHR_W-1:0] msh_write_idx;
  input logic msh_rret_valid;
  input logic axs_mret_ready;
  input logic [ROB_W-1:0] msh_rret_rob;
  input logic msh_wdone_valid;
  input logic [WDB_W-1:0] msh_wdone_wdb;
  input logic msh_ans_finish;
  input logic [MSHR_W-1:0] msh_ans_idx;
  input logic [WBBS-1:0] wbb_live;
  input logic [LA_W-1:0] wbb_addr[WBBS];
  input logic [MWRS-1:0] trk_valid;
  input logic [MWRS*LA_W-1:0] trk_addr;
  input logic [1:0] mwr_valid;
  input logic [LA_W-1:0] mwr_addr[2];
  input logic [ROW_W-1:0] tag_ram_row[SETS];
  input logic [RROW_W-1:0] rs_ram_row[SETS];
  input logic [PIPES*2-1:0] twb_valid;
  input logic [PIPES-1:0] twb_older;
  input logic [SET_W-1:0] twb_set[PIPES*2];
  input logic [ROW_W-1:0] twb_data[PIPES*2];
  input logic [PARTS*LEVEL_W-1:0] thr_level;
  input logic [PARTS-1:0] thr_restart;
  input logic [PARTS-1:0] thr_close;
  input logic thr_div_write;
  input logic [PART_W-1:0] thr_div_part;
  input logic [PIPES-1:0] rd_arb_ready;
  input logic [PIPES-1:0] probe_ready;
  input logic [PIPES-1:0] other_urgent;
  input logic [PIPES-1:0] rd_head_valid;
  input logic [PIPES-1:0] rd_grant;
  input logic [PIPES-1:0] s5_hold;
  input logic [PIPES-1:0] fupd_wait;

  // tracked line and ID, taken from undriven nets in the reset cycle; the proof leaves an
  // undriven net free
  wire [LA_W-1:0] free_line;
  wire [AXI_ID_W-1:0] free_id;
  logic [LA_W-1:0] line;
  logic [AXI_ID_W-1:0] id;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line <= free_line;
      id <= free_id;
    end
  end

  // handshakes
  wire aw_go = s_awvalid && s_awready;
  wire w_go = s_wvalid && s_wready;
  wire b_go = s_bvalid && s_bready;
  wire ar_go = s_arvalid && s_arready;
  wire r_go = s_rvalid && s_rready;

  // bursts the slice answers with SLVERR
  function automatic logic unsupported(input logic [PA_W-1:0] addr, input logic [7:0] len,
                                       input logic [2:0] size, input logic [1:0] burst);
    logic [14:0] start;
    logic [14:0] span;
    start = 15'(addr[11:0]) & ~((15'd1 << size) - 15'd1);
    span = 15'(len + 9'd1) << size;
    case (burst)
      2'b01: unsupported = size > 3'd6 || start + span > 15'd4096;
      2'b10:
      unsupported = size > 3'd6 || !(len == 8'd1 || len == 8'd3 || len == 8'd7 || len == 8'd15) ||
          (addr[11:0] & ((12'd1 << size) - 12'd1)) != 12'd0;
      default: unsupported = 1'b1;
    endcase
  endfunction

  // write bursts awaiting their W beats, in AW order
  logic [1:0] aw_count_q, aw_count;
  logic [7:0] aw_len_q[AW_DEPTH], aw_len[AW_DEPTH];
  logic [AW_DEPTH-1:0] aw_mine_q, aw_mine;
  logic [AW_DEPTH-1:0] aw_err_q, aw_err;
  logic [7:0] w_beat_q;
  wire w_done = w_go && aw_count_q != 0 && w_beat_q == aw_len_q[0];

  always_comb begin
    aw_count = aw_count_q;
    aw_len = aw_len_q;
    aw_mine = aw_mine_q;
    aw_err = aw_err_q;
    if (w_done) begin
      for (int i = 0; i < AW_DEPTH - 1; i++) begin
        aw_len[i]  = aw_len_q[i+1];
        aw_mine[i] = aw_mine_q[i+1];
        aw_err[i]  = aw_err_q[i+1];
      end
      aw_count = aw_count - 2'd1;
    end
    if (aw_go && aw_count < AW_DEPTH) begin
      aw_len[aw_count]  = s_awlen;
      aw_mine[aw_count] = s_awid == id;
      aw_err[aw_count]  = unsupported(s_awaddr, s_awlen, s_awsize, s_awburst);
      aw_count = aw_count + 2'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count_q <= '0;
      aw_mine_q <= '0;
      aw_err_q <= '0;
      w_beat_q <= '0;
      for (int i = 0; i < AW_DEPTH; i++) aw_len_q[i] <= '0;
    end else begin
      aw_count_q <= aw_count;
      aw_len_q <= aw_len;
      aw_mine_q <= aw_mine;
      aw_err_q <= aw_err;
      if (w_go) w_beat_q <= w_done ? 8'd0 : w_beat_q + 8'd1;
    end
  end

  // writes of the tracked ID with their W done and B owed, in AW order
  logic [2:0] b_owed_q, b_owed;
  logic [2:0] b_open_q;
  logic [3:0] b_err_q, b_err;
  always_comb begin
    b_owed = b_owed_q;
    b_err = b_err_q;
    if (b_go && s_bid == id && b_owed_q != 0) begin
      b_owed = b_owed - 3'd1;
      b_err  = b_err >> 1;
    end
    if (w_done && aw_mine_q[0] && b_owed < 3'd4) begin
      b_err[b_owed[1:0]] = aw_err_q[0];
      b_owed = b_owed + 3'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_owed_q <= '0;
      b_open_q <= '0;
      b_err_q  <= '0;
    end else begin
      b_owed_q <= b_owed;
      b_err_q  <= b_err;
      b_open_q <= b_open_q + 3'(aw_go && s_awid == id) - 3'(b_go && s_bid == id);
    end
  end

  // read bursts of the tracked ID, in AR order
  logic [2:0] r_open_q, r_open;
  logic [7:0] r_len_q[RD_DEPTH], r_len[RD_DEPTH];
  logic [RD_DEPTH-1:0] r_err_q, r_err;
  logic [7:0] r_beat_q;
  always_comb begin
    r_open = r_open_q;
    r_len = r_len_q;
    r_err = r_err_q;
    if (r_go && s_rid == id && s_rlast && r_open_q != 0) begin
      for (int i = 0; i < RD_DEPTH - 1; i++) begin
        r_len[i] = r_len_q[i+1];
        r_err[i] = r_err_q[i+1];
      end
      r_open = r_open - 3'd1;
    end
    if (ar_go && s_arid == id && r_open < RD_DEPTH) begin
      r_len[r_open[1:0]] = s_arlen;
      r_err[r_open[1:0]] = unsupported(s_araddr, s_arlen, s_arsize, s_arburst);
      r_open = r_open + 3'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_open_q <= '0;
      r_err_q  <= '0;
      r_beat_q <= '0;
      for (int i = 0; i < RD_DEPTH; i++) r_len_q[i] <= '0;
    end else begin
      r_open_q <= r_open;
      r_len_q  <= r_len;
      r_err_q  <= r_err;
      if (r_go && s_rid == id) r_beat_q <= s_rlast ? 8'd0 : r_beat_q + 8'd1;
    end
  end

  // memory reads and writes in flight, by ID; a W beat may come before its AW
  logic [MEM_IDS-1:0] mrd_open_q;
  logic [MEM_IDS-1:0] maw_open_q;
  logic [MEM_IDS-1:0] mw_done_q, mw_done;
  logic [MEM_ID_W-1:0] mw_order_q[MEM_IDS], mw_order[MEM_IDS];
  logic [3:0] mw_count_q, mw_count;
  logic [3:0] mw_early_q, mw_early;
  always_comb begin
    mw_count = mw_count_q;
    mw_early = mw_early_q;
    mw_done  = mw_done_q;
    mw_order = mw_order_q;
    if (m_bvalid && m_bready) mw_done[m_bid[2:0]] = 1'b0;
    if (m_awvalid && m_awready) begin
      mw_order[mw_count[2:0]] = m_awid;
      mw_count = mw_count + 4'd1;
    end
    if (m_wvalid && m_wready && m_wlast) mw_early = mw_early + 4'd1;
    if (mw_early != 0 && mw_count != 0) begin
      mw_done[mw_order[0][2:0]] = 1'b1;
      for (int i = 0; i < MEM_IDS - 1; i++) mw_order[i] = mw_order[i+1];
      mw_count = mw_count - 4'd1;
      mw_early = mw_early - 4'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrd_open_q <= '0;
      maw_open_q <= '0;
      mw_done_q  <= '0;
      mw_count_q <= '0;
      mw_early_q <= '0;
      for (int i = 0; i < MEM_IDS; i++) mw_order_q[i] <= '0;
    end else begin
      if (m_arvalid && m_arready) mrd_open_q[m_arid[2:0]] <= 1'b1;
      if (m_rvalid && m_rready && m_rlast) mrd_open_q[m_rid[2:0]] <= 1'b0;
      if (m_awvalid && m_awready) maw_open_q[m_awid[2:0]] <= 1'b1;
      if (m_bvalid && m_bready) maw_open_q[m_bid[2:0]] <= 1'b0;
      mw_done_q  <= mw_done;
      mw_count_q <= mw_count;
      mw_early_q <= mw_early;
      mw_order_q <= mw_order;
    end
  end

  // 6. cycles from the AR handshake of a supported read to the stage-1 grant of the first of its
  // line requests, while stage 5 of its pipe does not hold and no fill-side update waits there
  logic [3:0] reads_open_q;
  logic grant_wait_q;
  logic grant_pipe_q;
  logic [5:0] grant_age_q;
  logic [SET_W-1:0] ar_set;
  fl_set_hash #(
      .BUILD(BUILD)
  ) u_ar_hash (
      .line_addr(s_araddr[PA_W-1:OFF_W]),
      .set(ar_set)
  );
  wire read_taken = |rd_grant;
  wire grant_busy = grant_pipe_q ? (s5_hold[1] || fupd_wait[1]) : (s5_hold[0] || fupd_wait[0]);
  wire ar_busy = ar_set[0] ? (s5_hold[1] || fupd_wait[1]) : (s5_hold[0] || fupd_wait[0]);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open_q <= '0;
      grant_wait_q <= 1'b0;
      grant_pipe_q <= 1'b0;
      grant_age_q  <= '0;
    end else begin
      reads_open_q <= reads_open_q + 4'(ar_go) - 4'(r_go && s_rlast);
      if (ar_go) begin
        grant_wait_q <= !unsupported(s_araddr, s_arlen, s_arsize, s_arburst) && !ar_busy;
        grant_pipe_q <= ar_set[0];
        grant_age_q  <= '0;
      end else if (read_taken || grant_busy || (r_go && s_rlast)) begin
        grant_wait_q <= 1'b0;
      end else if (grant_wait_q && grant_age_q != '1) begin
        grant_age_q <= grant_age_q + 6'd1;
      end
    end
  end
  wire grant_in_time = !grant_wait_q || grant_busy || grant_age_q < GRANT_BOUND;

`ifdef FORMAL
  // reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  as_reset :
  assume property (@(posedge clk) disable iff (1'b0) rst_n == !init_q);

  // requests and responses stay until taken, with their payload
  logic aw_wait_q, w_wait_q, ar_wait_q, mr_wait_q, mb_wait_q;
  logic [AXI_ID_W+PA_W+8+3+2+1+AXI_USER_W-1:0] aw_held_q, ar_held_q;
  logic [STRB_W:0] w_held_q;
  logic [MEM_ID_W+2:0] mr_held_q;
  logic [MEM_ID_W+1:0] mb_held_q;
  wire [AXI_ID_W+PA_W+8+3+2+1+AXI_USER_W-1:0] aw_now =
      {s_awid, s_awaddr, s_awlen, s_awsize, s_awburst, s_awlock, s_awuser};
  wire [AXI_ID_W+PA_W+8+3+2+1+AXI_USER_W-1:0] ar_now =
      {s_arid, s_araddr, s_arlen, s_arsize, s_arburst, s_arlock, s_aruser};
  always_ff @(posedge clk) begin
    aw_wait_q <= rst_n && s_awvalid && !s_awready;
    w_wait_q  <= rst_n && s_wvalid && !s_wready;
    ar_wait_q <= rst_n && s_arvalid && !s_arready;
    mr_wait_q <= rst_n && m_rvalid && !m_rready;
    mb_wait_q <= rst_n && m_bvalid && !m_bready;
    aw_held_q <= aw_now;
    ar_held_q <= ar_now;
    w_held_q  <= {s_wstrb, s_wlast};
    mr_held_q <= {m_rid, m_rresp, m_rlast};
    mb_held_q <= {m_bid, m_bresp};
  end

  always_comb begin
    if (!init_q) begin
      as_aw_stable : assume (!aw_wait_q || (s_awvalid && aw_now == aw_held_q));
      as_ar_stable : assume (!ar_wait_q || (s_arvalid && ar_now == ar_held_q));
      as_w_stable : assume (!w_wait_q || (s_wvalid && {s_wstrb, s_wlast} == w_held_q));
      as_r_stable : assume (!mr_wait_q || (m_rvalid && {m_rid, m_rresp, m_rlast} == mr_held_q));
      as_b_stable : assume (!mb_wait_q || (m_bvalid && {m_bid, m_bresp} == mb_held_q));
    end
    if (!rst_n) begin
      as_idle_reset : assume (!s_awvalid && !s_wvalid && !s_arvalid && !m_rvalid && !m_bvalid);
    end

    // exclusive accesses are performed as normal ones and are left out
    as_no_lock : assume (!s_awlock && !s_arlock);

    // AW leads its W beats, at most two bursts wait for W, and WLAST marks the last beat
    as_aw_room : assume (!s_awvalid || aw_wait_q || aw_count_q < AW_DEPTH);
    as_w_after_aw : assume (!s_wvalid || aw_count_q != 0);
    as_wlast : assume (!s_wvalid || s_wlast == (w_beat_q == aw_len_q[0]));

    // bursts of up to four beats, which is enough to split into several line requests
    as_short_bursts : assume ((!s_arvalid || s_arlen < 8'd4) && (!s_awvalid || s_awlen < 8'd4));

    // at most four reads and four writes of the tracked ID in flight
    as_r_room : assume (!s_arvalid || ar_wait_q || s_arid != id || r_open_q < RD_DEPTH);
    as_b_room : assume (!s_awvalid || aw_wait_q || s_awid != id || b_open_q < 3'd4);

    // memory answers only what it was asked, one beat per line
    as_mr_asked : assume (!m_rvalid || (m_rid < MEM_IDS && mrd_open_q[m_rid[2:0]] && m_rlast));
    as_mb_asked : assume (!m_bvalid || (m_bid < MEM_IDS && mw_done_q[m_bid[2:0]]));

    // the register port writes only, at most every other cycle
    as_reg_write_only : assume (!top_reg_rd);
`ifdef FL_MAINT
    // partition registers, and a range clean or a set/way clean with its arguments
    as_reg_maint : assume (!top_reg_wr || (top_reg_addr[15:8] >> PART_W) == (FL_PART_BASE[15:8] >> PART_W) &&
                           top_reg_addr[7:5] == 3'd0 && top_reg_addr[1:0] == 2'd0 ||
                           top_reg_addr == FL_MAINT_ADDR_LO || top_reg_addr == FL_MAINT_ADDR_HI ||
                           top_reg_addr == FL_MAINT_SIZE || top_reg_addr == FL_MAINT_CMD &&
                           (top_reg_wdata[3:0] == FL_MAINT_OP_CLEAN_RANGE ||
                            top_reg_wdata[3:0] == FL_MAINT_OP_CLEAN_SETWAY));
`else
    as_reg_idle : assume (!top_reg_wr);
`endif
`ifdef FL_QUOTA
    // MSHR_MAX stays at the value of 1 that the script gives both partitions at reset
    as_quota_kept : assume (!top_reg_wr || (top_reg_addr[15:8] >> PART_W) != (FL_PART_BASE[15:8] >> PART_W) ||
                            top_reg_addr[7:0] != FL_PART_MSHR_MAX[7:0]);
`endif
  end

`ifdef FL_PROGRESS
  // reads only, so the pipes see demand reads, fill-side updates and prefetch probes
  always_comb as_reads_only : assume (!s_awvalid && !s_wvalid);
`endif

`ifdef FL_GRANT
  // reads only and one burst at a time, so no demand read waits behind another
  always_comb begin
    as_grant_reads_only : assume (!s_awvalid && !s_wvalid);
    as_one_burst : assume (!s_arvalid || ar_wait_q || reads_open_q == 0);
  end
`endif

`ifdef FL_QUICK
  // a memory that takes every request at once and answers whenever it owes a response,
  // and a slave master that takes every response, to shorten the event searches
  always_comb begin
    as_quick_ready : assume (m_arready && m_awready && m_wready && s_rready && s_bready);
    as_quick_read : assume (!(|mrd_open_q) || m_rvalid);
    as_quick_write : assume (!(|mw_done_q) || m_bvalid);
  end
`endif

`ifdef FL_QUICK_WRITES
  always_comb as_quick_no_reads : assume (!s_arvalid);
`endif

`ifdef FL_QUICK_NO_REGS
  always_comb as_quick_no_regs : assume (!top_reg_wr);
`endif

  logic reg_prev_q;
  always_ff @(posedge clk) reg_prev_q <= top_reg_wr || top_reg_rd;
  always_comb as_reg_spaced : assume (!reg_prev_q || !(top_reg_wr || top_reg_rd));

  // memory IDs must fit the model's table
  always_comb begin
    if (rst_n) begin
      p_mem_ar_id : assert (!m_arvalid || (m_arid < MEM_IDS && !mrd_open_q[m_arid[2:0]]));
      p_mem_aw_id : assert (!m_awvalid || (m_awid < MEM_IDS && !maw_open_q[m_awid[2:0]]));
      p_mem_ar_len : assert (!m_arvalid || m_arlen == 8'd0);
    end
  end
`endif

  // 1. answers at the slave
  wire r_asked = !s_rvalid || s_rid != id || r_open_q != 0;
  wire r_last_ok = !s_rvalid || s_rid != id || r_open_q == 0 || s_rlast == (r_beat_q == r_len_q[0]);
  wire b_asked = !s_bvalid || s_bid != id || b_owed_q != 0;

  // 5. same-ID order, seen in each burst's length and in the response of unsupported bursts
  wire r_order_ok = !s_rvalid || s_rid != id || r_open_q == 0 || !r_err_q[0] || s_rresp == RESP_SLVERR;
  wire b_order_ok = !s_bvalid || s_bid != id || b_owed_q == 0 || !b_err_q[0] || s_bresp == RESP_SLVERR;

  // 2. one MSHR per line
  logic two_mshrs;
  always_comb begin
    two_mshrs = 1'b0;
    for (int i = 0; i < MSHRS; i++) begin
      for (int j = i + 1; j < MSHRS; j++) begin
        if (msh_live[i] && msh_live[j] && msh_addr[i] == msh_addr[j]) two_mshrs = 1'b1;
      end
    end
  end

  // helper invariants of property 2, the MSHR unit's own proof and its rules for the pipe
  logic [PIPES*SET_W-1:0] cmd_set;
  for (genvar p = 0; p < PIPES; p++) begin : g_cmd_hash
    fl_set_hash #(
        .BUILD(BUILD)
    ) u_cmd_hash (
        .line_addr(tag_mcmd_addr[p*LA_W+:LA_W]),
        .set(cmd_set[p*SET_W+:SET_W])
    );
  end

  logic [MSHR_CNT_W-1:0] live_count;
  logic alloc_held;
  logic cmd_off_pipe;
  always_comb begin
    live_count = '0;
    for (int i = 0; i < MSHRS; i++) live_count = live_count + msh_live[i];
    alloc_held = 1'b0;
    cmd_off_pipe = 1'b0;
    for (int p = 0; p < PIPES; p++) begin
      if (tag_mcmd_valid[p] && cmd_set[p*SET_W] != p[0]) cmd_off_pipe = 1'b1;
      for (int i = 0; i < MSHRS; i++) begin
        if (tag_mcmd_valid[p] && tag_mcmd_op[p*MCMD_W+:MCMD_W] == MCMD_ALLOC && msh_live[i] &&
            msh_addr[i] == tag_mcmd_addr[p*LA_W+:LA_W])
          alloc_held = 1'b1;
      end
    end
  end

  // 1. targets merged into an MSHR and owed an answer, with the MSHR of each
  logic [ROBS-1:0] rd_owed_q;
  logic [WDBS-1:0] wr_owed_q;
  logic [MSHR_W-1:0] rd_mshr_q[ROBS];
  logic [MSHR_W-1:0] wr_mshr_q[WDBS];
  wire rd_answer = msh_rret_valid && axs_mret_ready;
  wire wr_answer = msh_wdone_valid;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_owed_q <= '0;
      wr_owed_q <= '0;
      for (int r = 0; r < ROBS; r++) rd_mshr_q[r] <= '0;
      for (int w = 0; w < WDBS; w++) wr_mshr_q[w] <= '0;
    end else begin
      if (rd_answer) rd_owed_q[msh_rret_rob] <= 1'b0;
      if (wr_answer) wr_owed_q[msh_wdone_wdb] <= 1'b0;
      for (int p = 0; p < PIPES; p++) begin
        if (tag_mcmd_fire[p] && tag_mcmd_tgt[p*TGT_KIND_W+:TGT_KIND_W] == TGT_READ) begin
          rd_owed_q[tag_mcmd_rob[p*ROB_W+:ROB_W]] <= 1'b1;
          rd_mshr_q[tag_mcmd_rob[p*ROB_W+:ROB_W]] <= msh_write_idx[p*MSHR_W+:MSHR_W];
        end
        if (tag_mcmd_fire[p] && tag_mcmd_tgt[p*TGT_KIND_W+:TGT_KIND_W] == TGT_WRITE) begin
          wr_owed_q[tag_mcmd_wdb[p*WDB_W+:WDB_W]] <= 1'b1;
          wr_mshr_q[tag_mcmd_wdb[p*WDB_W+:WDB_W]] <= msh_write_idx[p*MSHR_W+:MSHR_W];
        end
      end
    end
  end

  // a target merged again while owed, an answer not owed, or an owed target left behind when
  // its MSHR is released
  logic target_twice;
  logic target_lost;
  always_comb begin
    target_twice = (rd_answer && !rd_owed_q[msh_rret_rob]) || (wr_answer && !wr_owed_q[msh_wdone_wdb]);
    for (int p = 0; p < PIPES; p++) begin
      if (tag_mcmd_fire[p] && tag_mcmd_tgt[p*TGT_KIND_W+:TGT_KIND_W] == TGT_READ &&
          rd_owed_q[tag_mcmd_rob[p*ROB_W+:ROB_W]])
        target_twice = 1'b1;
      if (tag_mcmd_fire[p] && tag_mcmd_tgt[p*TGT_KIND_W+:TGT_KIND_W] == TGT_WRITE &&
          wr_owed_q[tag_mcmd_wdb[p*WDB_W+:WDB_W]])
        target_twice = 1'b1;
    end
    target_lost = 1'b0;
    for (int r = 0; r < ROBS; r++) begin
      if (msh_ans_finish && rd_owed_q[r] && rd_mshr_q[r] == msh_ans_idx &&
          !(rd_answer && msh_rret_rob == r[ROB_W-1:0]))
        target_lost = 1'b1;
    end
    for (int w = 0; w < WDBS; w++) begin
      if (msh_ans_finish && wr_owed_q[w] && wr_mshr_q[w] == msh_ans_idx &&
          !(wr_answer && msh_wdone_wdb == w[WDB_W-1:0]))
        target_lost = 1'b1;
    end
  end

  // 3. dirty copies of the tracked line
  logic [SET_W-1:0] line_set;
  fl_set_hash #(
      .BUILD(BUILD)
  ) u_hash (
      .line_addr(line),
      .set(line_set)
  );

  // the newest tag write buffered for a set overrides the array
  function automatic logic [ROW_W-1:0] tag_row(input logic [SET_W-1:0] set);
    logic [ROW_W-1:0] row;
    int pipe;
    pipe = int'(set[0]);
    row = tag_ram_row[set];
    for (int k = 0; k < 2; k++) begin
      int e;
      e = pipe * 2 + ((k == 0) ? int'(twb_older[pipe]) : 1 - int'(twb_older[pipe]));
      if (twb_valid[e] && twb_set[e] == set) row = twb_data[e];
    end
    return row;
  endfunction

  logic [ROW_W-1:0] line_row;
  logic [2:0] dirty_copies;
  logic [1:0] tracked_writes;
  always_comb begin
    line_row = tag_row(line_set);
    dirty_copies = '0;
    tracked_writes = '0;
    for (int w = 0; w < WAYS; w++) begin
      logic [TENT_W-1:0] entry;
      entry = line_row[w*TCODE_W+:TENT_W];
      if (entry[TP_VALID] && entry[TP_DIRTY] && entry[TAG_W-1:0] == line[LA_W-1:SET_W])
        dirty_copies = dirty_copies + 3'd1;
    end
    for (int e = 0; e < MSHRS; e++) begin
      if (msh_live[e] && msh_noalloc[e] && msh_written[e] && msh_addr[e] == line)
        dirty_copies = dirty_copies + 3'd1;
    end
    for (int e = 0; e < WBBS; e++) begin
      if (wbb_live[e] && wbb_addr[e] == line) dirty_copies = dirty_copies + 3'd1;
    end
    for (int e = 0; e < MWRS; e++) begin
      if (trk_valid[e] && trk_addr[e*LA_W+:LA_W] == line) tracked_writes = tracked_writes + 2'd1;
    end
  end

  // 3. the tracked line's newest data, once dirty, stays held until memory answers its write
  logic line_held;
  logic line_held_q;
  logic line_written_q;
  always_comb begin
    line_held = dirty_copies != 0 || tracked_writes != 0;
    for (int e = 0; e < 2; e++) begin
      if (mwr_valid[e] && mwr_addr[e] == line) line_held = 1'b1;
    end
    line_held = line_held && &tag_init_done;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_held_q <= 1'b0;
      line_written_q <= 1'b0;
    end else begin
      line_held_q <= line_held;
      line_written_q <= m_bvalid && m_bid < MWRS && trk_valid[m_bid[MWR_W-1:0]] &&
          trk_addr[m_bid[MWR_W-1:0]*LA_W+:LA_W] == line;
    end
  end

  // 3. a write never hits a line that a live write-back entry holds
  logic write_hit_beside_entry;
  always_comb begin
    write_hit_beside_entry = 1'b0;
    for (int p = 0; p < PIPES; p++) begin
      if (tag_mon_valid[p] && tag_mon_src[p*MSRC_W+:MSRC_W] == MSRC_WRITE &&
          tag_mon_out[p*MOUT_W+:MOUT_W] == MOUT_HIT) begin
        for (int e = 0; e < WBBS; e++) begin
          if (wbb_live[e] && wbb_addr[e] == tag_mon_addr[p*LA_W+:LA_W]) write_hit_beside_entry = 1'b1;
        end
      end
    end
  end

  // 4. victims, against the retained bits of the commit cycle and the mask of the cycle before,
  // which is the one that stage 5 checks
  logic [PARTS*WAYS-1:0] mask_q;
  logic [PARTS*WAYS-1:0] commit_mask_q;
  logic [SETS*WAYS-1:0] retained_q;
  always_ff @(posedge clk) begin
    mask_q <= qos_way_mask;
    commit_mask_q <= mask_q;
    for (int s = 0; s < SETS; s++) begin
      logic [ROW_W-1:0] row;
      row = tag_row(s[SET_W-1:0]);
      for (int w = 0; w < WAYS; w++) begin
        retained_q[s*WAYS+w] <= row[w*TCODE_W+TP_VALID] && row[w*TCODE_W+TP_RETAINED];
      end
    end
  end

  logic victim_in_mask;
  logic victim_free;
  always_comb begin
    victim_in_mask = 1'b1;
    victim_free = 1'b1;
    for (int p = 0; p < PIPES; p++) begin
      logic [MOUT_W-1:0] out;
      int part, way, set;
      out = tag_mon_out[p*MOUT_W+:MOUT_W];
      part = int'(tag_mon_part[p*PART_W+:PART_W]);
      way = int'(tag_mon_way[p*WAY_W+:WAY_W]);
      set = int'(tag_mon_set[p*SET_W+:SET_W]);
      if (tag_mon_valid[p] && (out == MOUT_ALLOC || out == MOUT_FULLWRITE)) begin
        if (!commit_mask_q[part*WAYS+way]) victim_in_mask = 1'b0;
        if (retained_q[set*WAYS+way]) victim_free = 1'b0;
      end
    end
  end

  // 7. throttle levels
  logic [PARTS*LEVEL_W-1:0] level_prev_q;
  logic [PARTS-1:0] restart_prev_q;
  logic [PARTS-1:0] write_prev_q;
  logic [PARTS-1:0] computed_q;
  logic [PARTS-1:0] level_write;
  always_comb begin
    for (int p = 0; p < PARTS; p++) level_write[p] = thr_div_write && thr_div_part == p[PART_W-1:0];
  end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_prev_q <= {PARTS{3'd3}};
      restart_prev_q <= '1;
      write_prev_q <= '0;
      computed_q <= '0;
    end else begin
      level_prev_q <= thr_level;
      restart_prev_q <= thr_restart;
      write_prev_q <= level_write;
      computed_q <= (computed_q | level_write) & ~thr_close & ~thr_restart;
    end
  end

  logic level_in_range;
  logic level_one_step;
  logic level_once;
  always_comb begin
    level_in_range = 1'b1;
    level_one_step = 1'b1;
    level_once = 1'b1;
    for (int p = 0; p < PARTS; p++) begin
      logic [LEVEL_W-1:0] level_now, level_before;
      level_now = thr_level[p*LEVEL_W+:LEVEL_W];
      level_before = level_prev_q[p*LEVEL_W+:LEVEL_W];
      if (level_now > LEVEL_MAX[LEVEL_W-1:0]) level_in_range = 1'b0;
      if (!restart_prev_q[p] && level_now != level_before &&
          !(write_prev_q[p] && (level_now == level_before + 3'd1 || level_before == level_now + 3'd1)))
        level_one_step = 1'b0;
      if (level_write[p] && computed_q[p]) level_once = 1'b0;
    end
  end

  // 6. ready cycles of the read source, in which a read candidate is valid and not blocked by its
  // set, and the pipe may grant
  logic [1:0] ready_miss_q[PIPES];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < PIPES; p++) ready_miss_q[p] <= '0;
    end else begin
      for (int p = 0; p < PIPES; p++) begin
        if (!rd_head_valid[p] || rd_grant[p]) ready_miss_q[p] <= '0;
        else if (rd_arb_ready[p] && ready_miss_q[p] != 2'd3)
          ready_miss_q[p] <= ready_miss_q[p] + 2'd1;
      end
    end
  end

  // with reads only, a ready read gives way to an urgent source and to nothing else
  logic ready_grant_ok;
  logic ready_first_ok;
  always_comb begin
    ready_grant_ok = 1'b1;
    ready_first_ok = 1'b1;
    for (int p = 0; p < PIPES; p++) begin
      if (rd_arb_ready[p] && !rd_grant[p] && ready_miss_q[p] >= READY_BOUND - 1)
        ready_grant_ok = 1'b0;
      if (rd_arb_ready[p] && !rd_grant[p] && !other_urgent[p]) ready_first_ok = 1'b0;
    end
  end

  // round-trip events: lines pushed to the write-back buffer as an evicted victim and by a
  // range clean, and whether every read so far committed as a miss
  logic read_missed_q;
  logic read_hit_q;
  logic victim_seen_q;
  logic clean_seen_q;
  logic [LA_W-1:0] victim_line_q;
  logic [LA_W-1:0] clean_line_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_missed_q <= 1'b0;
      read_hit_q <= 1'b0;
      victim_seen_q <= 1'b0;
      clean_seen_q <= 1'b0;
      victim_line_q <= '0;
      clean_line_q <= '0;
    end else begin
      for (int p = 0; p < PIPES; p++) begin
        if (tag_mon_valid[p] && tag_mon_src[p*MSRC_W+:MSRC_W] == MSRC_READ) begin
          if (tag_mon_out[p*MOUT_W+:MOUT_W] == MOUT_HIT) read_hit_q <= 1'b1;
          if (tag_mon_out[p*MOUT_W+:MOUT_W] == MOUT_ALLOC) read_missed_q <= 1'b1;
        end
        if (tag_bcmd_fire[p] && tag_bcmd_op[p*BCMD_W+:BCMD_W] == BCMD_PUSH_VICTIM) begin
          if (!tag_bcmd_mnt[p]) begin
            victim_seen_q <= 1'b1;
            victim_line_q <= tag_bcmd_addr[p*LA_W+:LA_W];
          end else if (mnt_range) begin
            clean_seen_q <= 1'b1;
            clean_line_q <= tag_bcmd_addr[p*LA_W+:LA_W];
          end
        end
      end
    end
  end

  wire aw_taken = m_awvalid && m_awready;
  wire [LA_W-1:0] aw_line = m_awaddr[PA_W-1:OFF_W];
  wire read_miss_data = s_rvalid && s_rresp == RESP_OKAY && read_missed_q && !read_hit_q;
  wire victim_written = aw_taken && victim_seen_q && aw_line == victim_line_q;
  wire line_from_buffer = |(tag_bcmd_fire & {tag_bcmd_op[BCMD_W+:BCMD_W] == BCMD_TAKE,
                                            tag_bcmd_op[0+:BCMD_W] == BCMD_TAKE});
  wire range_clean_written = aw_taken && clean_seen_q && aw_line == clean_line_q;
  wire write_merged = |(tag_mon_valid & {
    tag_mon_src[MSRC_W+:MSRC_W] == MSRC_WRITE && tag_mon_out[MOUT_W+:MOUT_W] == MOUT_MERGE,
    tag_mon_src[0+:MSRC_W] == MSRC_WRITE && tag_mon_out[0+:MOUT_W] == MOUT_MERGE
  });

`ifdef FL_REACH
  // each event as an assertion that it never occurs, so that its counterexample gives the
  // first cycle at which the event can occur
  always_comb begin
    if (rst_n) begin
      reach_read_miss_data : assert (!read_miss_data);
      reach_victim_written : assert (!victim_written);
      reach_line_from_buffer : assert (!line_from_buffer);
      reach_range_clean_written : assert (!range_clean_written);
      reach_write_merged : assert (!write_merged);
    end
  end
`endif

  // consistent idle cache: every tag entry with its own check bits, every replacement-state
  // row with even parity, and the valid tags of a set distinct
  logic [SETS*WAYS-1:0] entry_coded;
  for (genvar s = 0; s < SETS; s++) begin : g_set_code
    for (genvar w = 0; w < WAYS; w++) begin : g_way_code
      logic [TCHK_W-1:0] check;
      fl_ecc_enc #(
          .DW(TENT_W),
          .CW(TCHK_W)
      ) u_enc (
          .data(tag_ram_row[s][w*TCODE_W+:TENT_W]),
          .poison(1'b0),
          .check(check)
      );
      assign entry_coded[s*WAYS+w] = check == tag_ram_row[s][w*TCODE_W+TENT_W+:TCHK_W];
    end
  end

  logic arrays_consistent;
  always_comb begin
    arrays_consistent = &entry_coded;
    for (int s = 0; s < SETS; s++) begin
      if (^rs_ram_row[s]) arrays_consistent = 1'b0;
      for (int w = 0; w < WAYS; w++) begin
        for (int v = w + 1; v < WAYS; v++) begin
          logic [TENT_W-1:0] first, second;
          first = tag_ram_row[s][w*TCODE_W+:TENT_W];
          second = tag_ram_row[s][v*TCODE_W+:TENT_W];
          if (first[TP_VALID] && second[TP_VALID] && first[TAG_W-1:0] == second[TAG_W-1:0])
            arrays_consistent = 1'b0;
        end
      end
    end
  end

  // idle: tags initialized, the tag write buffers drained, and no MSHR, write-back entry,
  // memory write or tracker entry live
  wire cache_idle = &tag_init_done && !(|twb_valid) && !(|msh_live) && !(|wbb_live) &&
      !(|mwr_valid) && !(|trk_valid);

`ifdef FL_FILLED
  // the filled start: the arrays hold any consistent idle contents in the reset cycle, which
  // no write changes, and the script sets the init-done flags' reset values
  always_comb as_filled : assume (!init_q || arrays_consistent);
`endif

  // proved forms, one expression each
  always_comb begin
    if (rst_n) begin
`ifdef FL_MAINT
      p_r_asked : assert (r_asked);
      p_r_last : assert (r_last_ok);
      p_b_asked : assert (b_asked);
      p_one_mshr_per_line : assert (!two_mshrs);
      p_free_count : assert (msh_free_cnt == MSHRS - live_count);
      p_target_once : assert (!target_twice);
      p_target_kept : assert (!target_lost);
      p_alloc_new : assert (!alloc_held);
      p_cmd_own_set : assert (!cmd_off_pipe);
      p_one_dirty_copy : assert (!(&tag_init_done) || dirty_copies <= 3'd1);
      p_one_tracked_write : assert (tracked_writes <= 2'd1);
      p_dirty_kept : assert (!line_held_q || line_held || line_written_q);
      p_idle_consistent : assert (!cache_idle || arrays_consistent);
      p_write_hit_refused : assert (!write_hit_beside_entry);
      p_r_order : assert (r_order_ok && r_last_ok);
      p_b_order : assert (b_order_ok);
      p_victim_in_mask : assert (victim_in_mask);
      p_victim_not_retained : assert (victim_free);
      p_level_range : assert (level_in_range);
      p_level_step : assert (level_one_step);
      p_level_once : assert (level_once);
`endif
`ifdef FL_PROGRESS
      p_read_ready : assert (ready_grant_ok);
      p_read_first : assert (ready_first_ok);
`endif
`ifdef FL_GRANT
      p_read_grant : assert (grant_in_time);
`endif
    end
  end

endmodule

bind fl_slice fl_slice_prop #(
    .BUILD(BUILD)
) u_slice_prop (
    .clk(clk),
    .rst_n(rst_n),
    .s_awvalid(s_awvalid),
    .s_awready(s_awready),
    .s_awid(s_awid),
    .s_awaddr(s_awaddr),
    .s_awlen(s_awlen),
    .s_awsize(s_awsize),
    .s_awburst(s_awburst),
    .s_awlock(s_awlock),
    .s_awuser(s_awuser),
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
    .s_araddr(s_araddr),
    .s_arlen(s_arlen),
    .s_arsize(s_arsize),
    .s_arburst(s_arburst),
    .s_arlock(s_arlock),
    .s_aruser(s_aruser),
    .s_rvalid(s_rvalid),
    .s_rready(s_rready),
    .s_rid(s_rid),
    .s_rresp(s_rresp),
    .s_rlast(s_rlast),
    .m_awvalid(m_awvalid),
    .m_awready(m_awready),
    .m_awid(m_awid),
    .m_awaddr(m_awaddr),
    .m_wvalid(m_wvalid),
    .m_wready(m_wready),
    .m_wlast(m_wlast),
    .m_bvalid(m_bvalid),
    .m_bready(m_bready),
    .m_bid(m_bid),
    .m_bresp(m_bresp),
    .m_arvalid(m_arvalid),
    .m_arready(m_arready),
    .m_arid(m_arid),
    .m_arlen(m_arlen),
    .m_rvalid(m_rvalid),
    .m_rready(m_rready),
    .m_rid(m_rid),
    .m_rdata(m_rdata),
    .m_rresp(m_rresp),
    .m_rlast(m_rlast),
    .top_reg_wr(top_reg_wr),
    .top_reg_rd(top_reg_rd),
    .top_reg_addr(top_reg_addr),
    .top_reg_wdata(top_reg_wdata),
    .top_reg_strb(top_reg_strb),
    .tag_init_done(tag_init_done),
    .qos_way_mask(qos_way_mask),
    .tag_mon_valid(tag_mon_valid),
    .tag_mon_src(tag_mon_src),
    .tag_mon_out(tag_mon_out),
    .tag_mon_addr(tag_mon_addr),
    .tag_mon_set(tag_mon_set),
    .tag_mon_part(tag_mon_part),
    .tag_mon_way(tag_mon_way),
    .tag_bcmd_op(tag_bcmd_op),
    .tag_bcmd_addr(tag_bcmd_addr),
    .tag_bcmd_mnt(tag_bcmd_mnt),
    .tag_bcmd_fire(tag_bcmd_fire),
    .mnt_range(u_mnt.mnt_range_q),
    .msh_live(u_msh.u_ent.ent_live_q),
    .msh_noalloc(u_msh.u_ent.ent_noalloc_q),
    .msh_written(u_msh.u_ent.ent_written_q),
    .msh_addr(u_msh.u_ent.ent_addr_q),
    .msh_free_cnt(msh_free_cnt),
    .tag_mcmd_valid(tag_mcmd_valid),
    .tag_mcmd_op(tag_mcmd_op),
    .tag_mcmd_addr(tag_mcmd_addr),
    .tag_mcmd_fire(tag_mcmd_fire),
    .tag_mcmd_tgt(tag_mcmd_tgt),
    .tag_mcmd_rob(tag_mcmd_rob),
    .tag_mcmd_wdb(tag_mcmd_wdb),
    .msh_write_idx(u_msh.write_idx),
    .msh_rret_valid(msh_rret_valid),
    .axs_mret_ready(axs_mret_ready),
    .msh_rret_rob(msh_rret_rob),
    .msh_wdone_valid(msh_wdone_valid),
    .msh_wdone_wdb(msh_wdone_wdb),
    .msh_ans_finish(u_msh.ans_finish),
    .msh_ans_idx(u_msh.u_ans.ans_idx_q),
    .wbb_live(u_wbb.ent_live_q),
    .wbb_addr(u_wbb.ent_addr_q),
    .trk_valid(u_mem.trk_valid_q),
    .trk_addr(u_mem.trk_addr_q),
    .mwr_valid(u_mem.in_valid_q),
    .mwr_addr(u_mem.in_addr_q),
    .tag_ram_row('{
      g_pipe[0].u_tag.g_bank[0].u_ram.g_model.ram_mem[0],
      g_pipe[1].u_tag.g_bank[0].u_ram.g_model.ram_mem[0],
      g_pipe[0].u_tag.g_bank[1].u_ram.g_model.ram_mem[0],
      g_pipe[1].u_tag.g_bank[1].u_ram.g_model.ram_mem[0]
    }),
    .rs_ram_row('{
      g_pipe[0].u_tag.u_rstate.g_model.ram_mem[0],
      g_pipe[1].u_tag.u_rstate.g_model.ram_mem[0],
      g_pipe[0].u_tag.u_rstate.g_model.ram_mem[1],
      g_pipe[1].u_tag.u_rstate.g_model.ram_mem[1]
    }),
    .twb_valid({g_pipe[1].u_tag.u_twb.twb_valid_q, g_pipe[0].u_tag.u_twb.twb_valid_q}),
    .twb_older({g_pipe[1].u_tag.u_twb.twb_older_q, g_pipe[0].u_tag.u_twb.twb_older_q}),
    .twb_set('{
      g_pipe[0].u_tag.u_twb.twb_set_q[0],
      g_pipe[0].u_tag.u_twb.twb_set_q[1],
      g_pipe[1].u_tag.u_twb.twb_set_q[0],
      g_pipe[1].u_tag.u_twb.twb_set_q[1]
    }),
    .twb_data('{
      g_pipe[0].u_tag.u_twb.twb_data_q[0],
      g_pipe[0].u_tag.u_twb.twb_data_q[1],
      g_pipe[1].u_tag.u_twb.twb_data_q[0],
      g_pipe[1].u_tag.u_twb.twb_data_q[1]
    }),
    .thr_level(thr_level),
    .thr_restart(u_thr.restart_vec),
    .thr_close(u_thr.close_vec),
    .thr_div_write(u_thr.div_write),
    .thr_div_part(u_thr.div_part_q),
    .rd_arb_ready({g_pipe[1].u_tag.u_s1.u_arb.arb_ready[0], g_pipe[0].u_tag.u_s1.u_arb.arb_ready[0]}),
    .probe_ready({g_pipe[1].u_tag.u_s1.u_arb.arb_ready[4], g_pipe[0].u_tag.u_s1.u_arb.arb_ready[4]}),
    .other_urgent({|g_pipe[1].u_tag.u_s1.u_arb.arb_urgent[4:1], |g_pipe[0].u_tag.u_s1.u_arb.arb_urgent[4:1]}),
    .rd_head_valid({g_pipe[1].u_tag.u_s1.tag_src_valid_s1[0], g_pipe[0].u_tag.u_s1.tag_src_valid_s1[0]}),
    .rd_grant({g_pipe[1].u_tag.u_s1.tag_grant_s1[0], g_pipe[0].u_tag.u_s1.tag_grant_s1[0]}),
    .s5_hold(tag_s5_hold),
    .fupd_wait({g_pipe[1].u_tag.u_s1.tag_fupd_wait, g_pipe[0].u_tag.u_s1.tag_fupd_wait})
);
