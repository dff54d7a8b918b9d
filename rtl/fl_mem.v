module fl_mem (
    clk,
    rst_n,
    m_awvalid,
    m_awready,
    m_awid,
    m_awaddr,
    m_awlen,
    m_awsize,
    m_awburst,
    m_wvalid,
    m_wready,
    m_wdata,
    m_wstrb,
    m_wlast,
    m_bvalid,
    m_bready,
    m_bid,
    m_bresp,
    m_arvalid,
    m_arready,
    m_arid,
    m_araddr,
    m_arlen,
    m_arsize,
    m_arburst,
    m_rvalid,
    m_rready,
    m_rid,
    m_rdata,
    m_rresp,
    m_rlast,
    msh_mrd_valid,
    mem_mrd_ready,
    msh_mrd_idx,
    msh_mrd_addr,
    msh_mrd_demand,
    mem_mrsp_valid,
    msh_mrsp_ready,
    mem_mrsp_idx,
    mem_mrsp_data,
    mem_mrsp_resp,
    wbb_mwr_valid,
    mem_mwr_ready,
    wbb_mwr_addr,
    wbb_mwr_data,
    wbb_mwr_strb,
    wbb_mwr_part,
    wbb_mwr_urgent,
    wbb_mwr_charged,
    wbb_mwr_snap,
    wbb_count,
    mnt_drain,
    mnt_snap,
    csr_drain_cfg,
    mem_wb_done,
    mem_wb_done_part,
    mem_snap_busy,
    mem_err_valid,
    mem_err_code,
    mem_err_info
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  input wire clk;
  input wire rst_n;

  // axi4 master
  output wire m_awvalid;
  input wire m_awready;
  output wire [MEM_ID_W-1:0] m_awid;
  output wire [PA_W-1:0] m_awaddr;
  output wire [7:0] m_awlen;
  output wire [2:0] m_awsize;
  output wire [1:0] m_awburst;
  output wire m_wvalid;
  input wire m_wready;
  output wire [DATA_W-1:0] m_wdata;
  output wire [STRB_W-1:0] m_wstrb;
  output wire m_wlast;
  input wire m_bvalid;
  output wire m_bready;
  input wire [MEM_ID_W-1:0] m_bid;
  input wire [1:0] m_bresp;
  output wire m_arvalid;
  input wire m_arready;
  output wire [MEM_ID_W-1:0] m_arid;
  output wire [PA_W-1:0] m_araddr;
  output wire [7:0] m_arlen;
  output wire [2:0] m_arsize;
  output wire [1:0] m_arburst;
  input wire m_rvalid;
  output wire m_rready;
  input wire [MEM_ID_W-1:0] m_rid;
  input wire [DATA_W-1:0] m_rdata;
  input wire [1:0] m_rresp;
  input wire m_rlast;

  // reads from the mshrs
  input wire msh_mrd_valid;
  output wire mem_mrd_ready;
  input wire [MSHR_W-1:0] msh_mrd_idx;
  input wire [LA_W-1:0] msh_mrd_addr;
  input wire msh_mrd_demand;
  output wire mem_mrsp_valid;
  input wire msh_mrsp_ready;
  output wire [MSHR_W-1:0] mem_mrsp_idx;
  output wire [DATA_W-1:0] mem_mrsp_data;
  output wire [1:0] mem_mrsp_resp;

  // writes from the write-back buffer
  input wire wbb_mwr_valid;
  output wire mem_mwr_ready;
  input wire [LA_W-1:0] wbb_mwr_addr;
  input wire [DATA_W-1:0] wbb_mwr_data;
  input wire [STRB_W-1:0] wbb_mwr_strb;
  input wire [PART_W-1:0] wbb_mwr_part;
  input wire wbb_mwr_urgent;
  input wire wbb_mwr_charged;
  input wire wbb_mwr_snap;
  input wire [WBB_CNT_W-1:0] wbb_count;
  input wire mnt_drain;
  input wire mnt_snap;
  input wire [REG_W-1:0] csr_drain_cfg;

  // completion and errors
  output wire mem_wb_done;
  output wire [PART_W-1:0] mem_wb_done_part;
  output wire mem_snap_busy;
  output wire mem_err_valid;
  output wire [ERR_W-1:0] mem_err_code;
  output wire [LA_W-1:0] mem_err_info;

  localparam [2:0] SIZE_LINE = 3'd6;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam integer RSP_W = MSHR_W + 2 + DATA_W;
  localparam integer INS = 2;

  integer i;

  // write tracker: one flop entry per outstanding write, compared in parallel
  reg [MWRS-1:0] trk_valid_q;
  reg [MWRS*LA_W-1:0] trk_addr_q;
  reg [MWRS*PART_W-1:0] trk_part_q;
  reg [MWRS-1:0] trk_chg_q;
  reg [MWRS-1:0] trk_snap_q;
  reg [MWRS-1:0] trk_wr_match;
  reg [MWR_W-1:0] trk_free_idx;

  // write intake: two entries taken from the write-back buffer, sent in order
  reg [INS-1:0] in_valid_q;
  reg [INS-1:0] in_chg_q;
  reg [INS-1:0] in_snap_q;
  reg [LA_W-1:0] in_addr_q[0:INS-1];
  reg [PART_W-1:0] in_part_q[0:INS-1];
  reg [DATA_W-1:0] in_data_q[0:INS-1];
  reg [STRB_W-1:0] in_strb_q[0:INS-1];
  reg in_rd_ptr_q;
  reg in_wr_ptr_q;
  reg [1:0] in_count_q;
  reg in_ready_q;
  reg [INS-1:0] in_valid_next;
  reg [INS-1:0] in_snap_next;
  reg [MWRS-1:0] trk_valid_next;
  reg [MWRS-1:0] trk_snap_next;

  wire in_head_valid = in_valid_q[in_rd_ptr_q];
  wire [LA_W-1:0] in_head_addr = in_addr_q[in_rd_ptr_q];

  always @(*) begin
    for (i = 0; i < MWRS; i = i + 1) begin
      trk_wr_match[i] = trk_valid_q[i] & (trk_addr_q[i*LA_W+:LA_W] == in_head_addr);
    end
  end

  always @(*) begin
    trk_free_idx = {MWR_W{1'b0}};
    for (i = MWRS - 1; i >= 0; i = i - 1) begin
      if (!trk_valid_q[i]) trk_free_idx = i[MWR_W-1:0];
    end
  end

  wire trk_full = &trk_valid_q;

  // tracker occupancy, for the intake's ready
  localparam integer TRK_CNT_W = MWR_W + 1;
  localparam [TRK_CNT_W-1:0] TRK_SIZE = MWRS[TRK_CNT_W-1:0];
  reg [TRK_CNT_W-1:0] trk_count_q;
  wire wr_hazard = |trk_wr_match;

  // read intake

  // Reads are taken into a receive buffer, so mem_mrd_ready leaves the count flops. A head whose
  // line has a write in the intake or the tracker moves to a held slot and waits there for that
  // write's B, and the reads behind it go on. The head stays in the buffer only when every held
  // slot is in use.
  localparam integer RD_W = 1 + MSHR_W + LA_W;
  localparam integer HELD = 2;

  wire rd_head_valid;
  wire rd_head_take;
  wire [RD_W-1:0] rd_head;

  fl_rx_buf #(
      .WIDTH(RD_W)
  ) u_rd_buf (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(msh_mrd_valid),
      .in_ready(mem_mrd_ready),
      .in_data({msh_mrd_demand, msh_mrd_idx, msh_mrd_addr}),
      .out_valid(rd_head_valid),
      .out_ready(rd_head_take),
      .out_data(rd_head)
  );

  wire [LA_W-1:0] rd_head_addr = rd_head[0+:LA_W];
  wire [MSHR_W-1:0] rd_head_idx = rd_head[LA_W+:MSHR_W];
  wire rd_head_demand = rd_head[RD_W-1];

  reg [HELD-1:0] held_valid_q;
  reg [HELD-1:0] held_demand_q;
  reg [LA_W-1:0] held_addr_q[0:HELD-1];
  reg [MSHR_W-1:0] held_idx_q[0:HELD-1];

  // a read waits for every write of its line in the intake or the tracker
  reg rd_head_hazard;
  reg [HELD-1:0] held_hazard;
  reg [HELD-1:0] held_go;
  integer k;
  always @(*) begin
    rd_head_hazard = 1'b0;
    held_hazard = {HELD{1'b0}};
    for (i = 0; i < MWRS; i = i + 1) begin
      if (trk_valid_q[i] && (trk_addr_q[i*LA_W+:LA_W] == rd_head_addr)) rd_head_hazard = 1'b1;
      for (k = 0; k < HELD; k = k + 1) begin
        if (trk_valid_q[i] && (trk_addr_q[i*LA_W+:LA_W] == held_addr_q[k])) held_hazard[k] = 1'b1;
      end
    end
    for (i = 0; i < INS; i = i + 1) begin
      if (in_valid_q[i] && (in_addr_q[i] == rd_head_addr)) rd_head_hazard = 1'b1;
      for (k = 0; k < HELD; k = k + 1) begin
        if (in_valid_q[i] && (in_addr_q[i] == held_addr_q[k])) held_hazard[k] = 1'b1;
      end
    end
    held_go = held_valid_q & ~held_hazard;
  end

  // read address channel

  // demand first, and among reads of one kind the held ones, which are older
  reg ar_valid_q;
  reg [MSHR_W-1:0] ar_idx_q;
  reg [LA_W-1:0] ar_addr_q;
  wire ar_free = ~ar_valid_q | m_arready;
  wire head_go = rd_head_valid & ~rd_head_hazard;
  reg [HELD-1:0] held_pick;
  reg head_pick;
  always @(*) begin
    held_pick = {HELD{1'b0}};
    head_pick = 1'b0;
    if (|(held_go & held_demand_q)) begin
      for (i = HELD - 1; i >= 0; i = i - 1) begin
        if (held_go[i] && held_demand_q[i]) held_pick = {{(HELD - 1) {1'b0}}, 1'b1} << i;
      end
    end else if (head_go && rd_head_demand) begin
      head_pick = 1'b1;
    end else if (|held_go) begin
      for (i = HELD - 1; i >= 0; i = i - 1) begin
        if (held_go[i]) held_pick = {{(HELD - 1) {1'b0}}, 1'b1} << i;
      end
    end else begin
      head_pick = head_go;
    end
  end

  reg [MSHR_W-1:0] pick_idx;
  reg [  LA_W-1:0] pick_addr;
  always @(*) begin
    pick_idx  = rd_head_idx;
    pick_addr = rd_head_addr;
    for (i = 0; i < HELD; i = i + 1) begin
      if (held_pick[i]) begin
        pick_idx  = held_idx_q[i];
        pick_addr = held_addr_q[i];
      end
    end
  end

  wire rd_go = ar_free & (head_pick | (|held_pick));
  wire [HELD-1:0] held_issue = held_pick & {HELD{ar_free}};

  // a head that must wait goes to the lowest free slot
  reg [HELD-1:0] held_load;
  always @(*) begin
    held_load = {HELD{1'b0}};
    for (i = HELD - 1; i >= 0; i = i - 1) begin
      if (!held_valid_q[i]) held_load = {{(HELD - 1) {1'b0}}, 1'b1} << i;
    end
    if (!(rd_head_valid && rd_head_hazard)) held_load = {HELD{1'b0}};
  end
  assign rd_head_take = (head_pick & ar_free) | (|held_load);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= {HELD{1'b0}};
    end else begin
      held_valid_q <= (held_valid_q & ~held_issue) | held_load;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < HELD; i = i + 1) begin
      if (held_load[i]) begin
        held_demand_q[i] <= rd_head_demand;
        held_addr_q[i] <= rd_head_addr;
        held_idx_q[i] <= rd_head_idx;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ar_valid_q <= 1'b0;
    else if (ar_free) ar_valid_q <= rd_go;
  end

  always @(posedge clk) begin
    if (rd_go) begin
      ar_idx_q  <= pick_idx;
      ar_addr_q <= pick_addr;
    end
  end

  assign m_arvalid = ar_valid_q;
  assign m_arid = {{(MEM_ID_W - MSHR_W) {1'b0}}, ar_idx_q};
  assign m_araddr = {ar_addr_q, {OFF_W{1'b0}}};
  assign m_arlen = 8'd0;
  assign m_arsize = SIZE_LINE;
  assign m_arburst = BURST_INCR;

  // read responses, two-entry buffer whose head stays in one register
  reg [1:0] rsp_count_q;
  reg [RSP_W-1:0] rsp_head_q;
  reg [RSP_W-1:0] rsp_tail_q;
  wire rsp_push = m_rvalid & m_rready;
  wire rsp_pop = mem_mrsp_valid & msh_mrsp_ready;
  wire [RSP_W-1:0] rsp_new = {m_rid[MSHR_W-1:0], m_rresp, m_rdata};
  wire [RSP_W-1:0] rsp_head = rsp_head_q;

  // ready outputs stay low until the first cycle out of reset
  reg mem_run_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_run_q <= 1'b0;
    end else begin
      mem_run_q <= 1'b1;
    end
  end

  assign m_rready = mem_run_q && (rsp_count_q != 2'd2);
  assign mem_mrsp_valid = rsp_count_q != 2'd0;
  assign mem_mrsp_idx = rsp_head[DATA_W+2+:MSHR_W];
  assign mem_mrsp_resp = rsp_head[DATA_W+:2];
  assign mem_mrsp_data = rsp_head[DATA_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_count_q <= 2'd0;
    end else begin
      if (rsp_push & ~rsp_pop) rsp_count_q <= rsp_count_q + 2'd1;
      else if (~rsp_push & rsp_pop) rsp_count_q <= rsp_count_q - 2'd1;
    end
  end

  always @(posedge clk) begin
    if (rsp_pop) begin
      if (rsp_count_q == 2'd2) rsp_head_q <= rsp_tail_q;
      else if (rsp_push) rsp_head_q <= rsp_new;
      if (rsp_push && (rsp_count_q == 2'd2)) rsp_tail_q <= rsp_new;
    end else if (rsp_push) begin
      if (rsp_count_q == 2'd0) rsp_head_q <= rsp_new;
      else rsp_tail_q <= rsp_new;
    end
  end

  // drain watermarks
  wire [7:0] high_mark = {3'b000, csr_drain_cfg[4:0]};
  wire [7:0] low_mark = {3'b000, csr_drain_cfg[12:8]};
  // the intake holds writes that the buffer would otherwise still hold
  wire [7:0] wbb_level = {{(8 - WBB_CNT_W) {1'b0}}, wbb_count} + {6'd0, in_count_q};
  wire over_high = wbb_level >= high_mark;
  reg drain_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) drain_q <= 1'b0;
    else if (over_high) drain_q <= 1'b1;
    else if (wbb_level <= low_mark) drain_q <= 1'b0;
  end

  // a read held behind a write of its own line does not count as waiting
  wire read_waiting = head_go | (|held_go);
  wire wr_allowed = wbb_mwr_urgent | mnt_drain | drain_q | over_high | ~read_waiting;

  // write address and data channels, each handshaken on its own
  reg aw_valid_q;
  reg [MWR_W-1:0] aw_idx_q;
  reg [LA_W-1:0] aw_addr_q;
  reg w_valid_q;
  reg [DATA_W-1:0] w_data_q;
  reg [STRB_W-1:0] w_strb_q;
  wire aw_free = ~aw_valid_q | m_awready;
  wire w_free = ~w_valid_q | m_wready;
  wire in_push = wbb_mwr_valid & in_ready_q;
  wire wr_go = in_head_valid & ~trk_full & ~wr_hazard & aw_free & w_free;
  wire [1:0] in_count_next = in_count_q + {1'b0, in_push} - {1'b0, wr_go};

  // The ready is a flop: the send policy of this cycle, room in the intake for one more entry,
  // room in the tracker for every write the intake will hold, and no write stalled at memory. A
  // write waits in the buffer, where lookups find it and can make it urgent or take it over, and
  // once taken it is sent as soon as the tracker and the channel registers allow.
  wire trk_free_evt = m_bvalid & trk_valid_q[m_bid[MWR_W-1:0]];
  wire [TRK_CNT_W-1:0] trk_count_next = trk_count_q + {{(TRK_CNT_W - 1) {1'b0}}, wr_go} -
      {{(TRK_CNT_W - 1) {1'b0}}, trk_free_evt};
  wire [TRK_CNT_W:0] trk_claimed = {1'b0, trk_count_next} + {{(TRK_CNT_W - 1) {1'b0}}, in_count_next};
  wire mem_stalled = (aw_valid_q & ~m_awready) | (w_valid_q & ~m_wready);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ready_q  <= 1'b0;
      in_count_q  <= 2'd0;
      trk_count_q <= {TRK_CNT_W{1'b0}};
      in_rd_ptr_q <= 1'b0;
      in_wr_ptr_q <= 1'b0;
      in_valid_q  <= {INS{1'b0}};
      in_snap_q   <= {INS{1'b0}};
    end else begin
      in_ready_q <= (in_count_next != 2'd2) & wr_allowed & (trk_claimed < {1'b0, TRK_SIZE}) & ~mem_stalled;
      trk_count_q <= trk_count_next;
      in_count_q <= in_count_next;
      if (in_push) in_wr_ptr_q <= ~in_wr_ptr_q;
      if (wr_go) in_rd_ptr_q <= ~in_rd_ptr_q;
      in_valid_q <= in_valid_next;
      in_snap_q  <= in_snap_next;
    end
  end

  always @(posedge clk) begin
    if (in_push) begin
      in_addr_q[in_wr_ptr_q] <= wbb_mwr_addr;
      in_part_q[in_wr_ptr_q] <= wbb_mwr_part;
      in_data_q[in_wr_ptr_q] <= wbb_mwr_data;
      in_strb_q[in_wr_ptr_q] <= wbb_mwr_strb;
      in_chg_q[in_wr_ptr_q]  <= wbb_mwr_charged;
    end
  end

  assign mem_mwr_ready = in_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
    end else begin
      if (aw_free) aw_valid_q <= wr_go;
      if (w_free) w_valid_q <= wr_go;
    end
  end

  always @(posedge clk) begin
    if (wr_go) begin
      aw_idx_q  <= trk_free_idx;
      aw_addr_q <= in_head_addr;
      w_data_q  <= in_data_q[in_rd_ptr_q];
      w_strb_q  <= in_strb_q[in_rd_ptr_q];
    end
  end

  assign m_awvalid = aw_valid_q;
  assign m_awid = {{(MEM_ID_W - MWR_W) {1'b0}}, aw_idx_q};
  assign m_awaddr = {aw_addr_q, {OFF_W{1'b0}}};
  assign m_awlen = 8'd0;
  assign m_awsize = SIZE_LINE;
  assign m_awburst = BURST_INCR;
  assign m_wvalid = w_valid_q;
  assign m_wdata = w_data_q;
  assign m_wstrb = w_strb_q;
  assign m_wlast = 1'b1;

  // write responses
  wire [MWR_W-1:0] b_idx = m_bid[MWR_W-1:0];
  wire b_error = m_bresp[1];

  assign m_bready = mem_run_q;

  // A write taken in the cycle of a maintenance snapshot is flagged with the ones already out,
  // in the intake or the tracker. The next values also give the registered snapshot busy.
  always @(*) begin
    for (i = 0; i < MWRS; i = i + 1) begin
      trk_valid_next[i] = trk_valid_q[i];
      trk_snap_next[i]  = trk_snap_q[i] | mnt_snap;
      if (wr_go && (trk_free_idx == i[MWR_W-1:0])) begin
        trk_valid_next[i] = 1'b1;
        trk_snap_next[i]  = in_snap_q[in_rd_ptr_q] | mnt_snap;
      end else if (m_bvalid && (b_idx == i[MWR_W-1:0])) begin
        trk_valid_next[i] = 1'b0;
      end
    end
    for (i = 0; i < INS; i = i + 1) begin
      in_valid_next[i] = in_valid_q[i];
      in_snap_next[i]  = in_snap_q[i] | mnt_snap;
      if (wr_go && (in_rd_ptr_q == i[0])) in_valid_next[i] = 1'b0;
      if (in_push && (in_wr_ptr_q == i[0])) begin
        in_valid_next[i] = 1'b1;
        in_snap_next[i]  = wbb_mwr_snap | mnt_snap;
      end
    end
  end

  reg snap_busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_valid_q <= {MWRS{1'b0}};
      trk_chg_q   <= {MWRS{1'b0}};
      trk_snap_q  <= {MWRS{1'b0}};
      snap_busy_q <= 1'b0;
    end else begin
      trk_valid_q <= trk_valid_next;
      trk_snap_q  <= trk_snap_next;
      snap_busy_q <= (|(trk_valid_next & trk_snap_next)) | (|(in_valid_next & in_snap_next));
      for (i = 0; i < MWRS; i = i + 1) begin
        if (wr_go && (trk_free_idx == i[MWR_W-1:0])) trk_chg_q[i] <= in_chg_q[in_rd_ptr_q];
      end
    end
  end

  always @(posedge clk) begin
    if (wr_go) begin
      trk_addr_q[trk_free_idx*LA_W+:LA_W] <= in_head_addr;
      trk_part_q[trk_free_idx*PART_W+:PART_W] <= in_part_q[in_rd_ptr_q];
    end
  end

  reg done_q;
  reg [PART_W-1:0] done_part_q;
  reg err_q;
  reg [LA_W-1:0] err_info_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
      err_q  <= 1'b0;
    end else begin
      done_q <= m_bvalid & trk_chg_q[b_idx];  // maintenance write-backs return no quota
      err_q  <= m_bvalid & b_error;
    end
  end

  always @(posedge clk) begin
    if (m_bvalid) begin
      done_part_q <= trk_part_q[b_idx*PART_W+:PART_W];
      err_info_q  <= trk_addr_q[b_idx*LA_W+:LA_W];
    end
  end

  assign mem_wb_done = done_q;
  assign mem_wb_done_part = done_part_q;
  assign mem_snap_busy = snap_busy_q;
  assign mem_err_valid = err_q;
  assign mem_err_code = ERR_MEM_WRITE;
  assign mem_err_info = err_info_q;

  // fields that carry nothing for single-line transfers: upper id bits, rlast, bresp bit 0 and
  // the upper drain register
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_ok = &{1'b0, m_bid, m_rid, m_rlast, m_bresp[0], csr_drain_cfg[REG_W-1:13],
      csr_drain_cfg[7:5]};
  /* verilator lint_on UNUSEDSIGNAL */


endmodule
