module fl_axs (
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
    s_rdata,
    s_rresp,
    s_rlast,
    mnt_ready,
    axs_rd_valid,
    tag_rd_ready,
    axs_rd_addr,
    axs_rd_part,
    axs_rd_rob,
    axs_wr_valid,
    tag_wr_ready,
    axs_wr_addr,
    axs_wr_part,
    axs_wr_wdb,
    axs_wr_full,
    tag_wdb_rd_en,
    tag_wdb_rd_idx,
    axs_wdb_rd_data,
    axs_wdb_rd_strb,
    tag_rans_valid,
    tag_rans_rob,
    tag_rans_kind,
    tag_rans_resp,
    tag_rans_wake,
    tag_rans_now,
    tag_rans_quota,
    tag_wans_valid,
    tag_wans_wdb,
    tag_wans_kind,
    tag_wans_resp,
    tag_wans_wake,
    tag_wans_now,
    tag_wans_quota,
    dat_rret_valid,
    axs_dret_ready,
    dat_rret_rob,
    dat_rret_data,
    dat_rret_resp,
    msh_rret_valid,
    axs_mret_ready,
    msh_rret_rob,
    msh_rret_data,
    msh_rret_resp,
    msh_wdone_valid,
    msh_wdone_wdb,
    msh_wdone_resp,
    msh_free_evt,
    wbb_free_evt,
    msh_wake_part,
    csr_part_entries,
    axs_quota_wait,
    axs_mshr_wait,
    axs_misroute_evt
);
  parameter integer BUILD = 0;
  parameter integer SLICE = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  input wire clk;
  input wire rst_n;

  // axi4 slave
  input wire s_awvalid;
  output wire s_awready;
  input wire [AXI_ID_W-1:0] s_awid;
  input wire [PA_W-1:0] s_awaddr;
  input wire [7:0] s_awlen;
  input wire [2:0] s_awsize;
  input wire [1:0] s_awburst;
  input wire s_awlock;
  input wire [AXI_USER_W-1:0] s_awuser;
  input wire s_wvalid;
  output wire s_wready;
  input wire [DATA_W-1:0] s_wdata;
  input wire [STRB_W-1:0] s_wstrb;
  input wire s_wlast;
  output wire s_bvalid;
  input wire s_bready;
  output wire [AXI_ID_W-1:0] s_bid;
  output wire [1:0] s_bresp;
  input wire s_arvalid;
  output wire s_arready;
  input wire [AXI_ID_W-1:0] s_arid;
  input wire [PA_W-1:0] s_araddr;
  input wire [7:0] s_arlen;
  input wire [2:0] s_arsize;
  input wire [1:0] s_arburst;
  input wire s_arlock;
  input wire [AXI_USER_W-1:0] s_aruser;
  output wire s_rvalid;
  input wire s_rready;
  output wire [AXI_ID_W-1:0] s_rid;
  output wire [DATA_W-1:0] s_rdata;
  output wire [1:0] s_rresp;
  output wire s_rlast;

  // tag arrays initialized
  input wire mnt_ready;

  // read line requests, one offer per pipe
  output wire [PIPES-1:0] axs_rd_valid;
  input wire [PIPES-1:0] tag_rd_ready;
  output wire [PIPES*LA_W-1:0] axs_rd_addr;
  output wire [PIPES*PART_W-1:0] axs_rd_part;
  output wire [PIPES*ROB_W-1:0] axs_rd_rob;

  // write line requests, valid one-hot by pipe
  output wire [PIPES-1:0] axs_wr_valid;
  input wire [PIPES-1:0] tag_wr_ready;
  output wire [LA_W-1:0] axs_wr_addr;
  output wire [PART_W-1:0] axs_wr_part;
  output wire [WDB_W-1:0] axs_wr_wdb;
  output wire axs_wr_full;

  // write data buffer reads per pipe
  input wire [PIPES-1:0] tag_wdb_rd_en;
  input wire [PIPES*WDB_W-1:0] tag_wdb_rd_idx;
  output wire [PIPES*DATA_W-1:0] axs_wdb_rd_data;
  output wire [PIPES*STRB_W-1:0] axs_wdb_rd_strb;

  // read answers per pipe
  input wire [PIPES-1:0] tag_rans_valid;
  input wire [PIPES*ROB_W-1:0] tag_rans_rob;
  input wire [PIPES*2-1:0] tag_rans_kind;
  input wire [PIPES*2-1:0] tag_rans_resp;
  input wire [PIPES*WAKE_W-1:0] tag_rans_wake;
  input wire [PIPES-1:0] tag_rans_now;
  input wire [PIPES-1:0] tag_rans_quota;

  // write answers per pipe
  input wire [PIPES-1:0] tag_wans_valid;
  input wire [PIPES*WDB_W-1:0] tag_wans_wdb;
  input wire [PIPES*2-1:0] tag_wans_kind;
  input wire [PIPES*2-1:0] tag_wans_resp;
  input wire [PIPES*WAKE_W-1:0] tag_wans_wake;
  input wire [PIPES-1:0] tag_wans_now;
  input wire [PIPES-1:0] tag_wans_quota;

  // read data of hits
  input wire dat_rret_valid;
  output wire axs_dret_ready;
  input wire [ROB_W-1:0] dat_rret_rob;
  input wire [DATA_W-1:0] dat_rret_data;
  input wire [1:0] dat_rret_resp;

  // read data and write completions of misses
  input wire msh_rret_valid;
  output wire axs_mret_ready;
  input wire [ROB_W-1:0] msh_rret_rob;
  input wire [DATA_W-1:0] msh_rret_data;
  input wire [1:0] msh_rret_resp;
  input wire msh_wdone_valid;
  input wire [WDB_W-1:0] msh_wdone_wdb;
  input wire [1:0] msh_wdone_resp;

  // free events that wake refused requests
  input wire msh_free_evt;
  input wire wbb_free_evt;
  input wire [PARTS-1:0] msh_wake_part;

  // reorder entries and write-data slots per partition, register copy
  input wire [PARTS*REG_W-1:0] csr_part_entries;

  // partitions with a line refused on MSHR_MAX or WB_MAX and not yet committed, and those with a
  // line that waits for an mshr of its partition
  output wire [PARTS-1:0] axs_quota_wait;
  output wire [PARTS-1:0] axs_mshr_wait;

  // misrouted burst accepted
  output wire axs_misroute_evt;

  // ports open once the tag arrays are initialized
  // they open from the flop alone, one cycle after mnt_ready, so that no AXI ready follows the
  // input in its cycle; mnt_ready falls only in reset, which clears the flop as well
  reg init_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_q <= 1'b0;
    end else begin
      init_q <= mnt_ready;
    end
  end
  wire port_ready = init_q;

  // misrouted bursts accepted by the splitters, for the interrupt status
  wire ar_misroute;
  wire aw_misroute;
  reg  misroute_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      misroute_q <= 1'b0;
    end else begin
      misroute_q <= ar_misroute || aw_misroute;
    end
  end

  assign axs_misroute_evt = misroute_q;

  // wake events are taken through a register, because they fan out to every parked entry; the
  // answer of a refusal is checked against the event in this register, and a parked entry wakes
  // on it one cycle later
  // the write-back event is kept a cycle longer for the answer check only, because a write-back
  // room can rise a cycle after its event and the commit of that cycle was answered without it
  reg msh_free_q;
  reg wbb_free_q;
  reg wbb_prev_q;
  reg [PARTS-1:0] wake_part_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msh_free_q <= 1'b0;
      wbb_free_q <= 1'b0;
      wbb_prev_q <= 1'b0;
      wake_part_q <= {PARTS{1'b0}};
    end else begin
      msh_free_q <= msh_free_evt;
      wbb_free_q <= wbb_free_evt;
      wbb_prev_q <= wbb_free_q;
      wake_part_q <= msh_wake_part;
    end
  end

  // quota wait per partition, registered because it reaches the splitters, the mshr owner and
  // both pipes
  // the ports have registers of their own, kept apart from the copy that fans out to every slot
  // and entry here, so that they leave the unit one buffer after the flop
  wire [PARTS-1:0] rob_quota_part;
  wire [PARTS-1:0] wr_quota_part;
  wire [PARTS-1:0] rob_mshr_part;
  wire [PARTS-1:0] wr_mshr_part;
  wire [PARTS-1:0] quota_wait_d = rob_quota_part | wr_quota_part;
  (* keep *) reg [PARTS-1:0] quota_wait_q;
  (* keep *) reg [PARTS-1:0] quota_port_q;
  reg  [PARTS-1:0] mshr_port_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quota_wait_q <= {PARTS{1'b0}};
      quota_port_q <= {PARTS{1'b0}};
      mshr_port_q  <= {PARTS{1'b0}};
    end else begin
      quota_wait_q <= quota_wait_d;
      quota_port_q <= quota_wait_d;
      mshr_port_q  <= rob_mshr_part | wr_mshr_part;
    end
  end

  assign axs_quota_wait = quota_port_q;
  assign axs_mshr_wait  = mshr_port_q;

  // entry limits, 0 as 1 and above the entries as all of them
  localparam integer READS_W = ROB_W + 1;
  localparam integer WRITES_W = WDB_W + 1;
  localparam integer READS_FIELD_W = 8;
  localparam integer WRITES_FIELD_W = 6;
  localparam integer READS_LSB = 0;
  localparam integer WRITES_LSB = 16;
  localparam [READS_FIELD_W-1:0] READS_ALL = ROBS[READS_FIELD_W-1:0];
  localparam [WRITES_FIELD_W-1:0] WRITES_ALL = WDBS[WRITES_FIELD_W-1:0];
  localparam [READS_W-1:0] READS_ONE = 1;
  localparam [WRITES_W-1:0] WRITES_ONE = 1;
  wire [PARTS*READS_W-1:0] read_limit;
  wire [PARTS*WRITES_W-1:0] write_limit;
  genvar g;
  generate
    for (g = 0; g < PARTS; g = g + 1) begin : g_limit
      wire [READS_FIELD_W-1:0] reads = csr_part_entries[g*REG_W+READS_LSB+:READS_FIELD_W];
      wire [WRITES_FIELD_W-1:0] writes = csr_part_entries[g*REG_W+WRITES_LSB+:WRITES_FIELD_W];
      assign read_limit[g*READS_W+:READS_W] = (reads == {READS_FIELD_W{1'b0}}) ? READS_ONE :
          (reads > READS_ALL) ? READS_ALL[READS_W-1:0] : reads[READS_W-1:0];
      assign write_limit[g*WRITES_W+:WRITES_W] = (writes == {WRITES_FIELD_W{1'b0}}) ? WRITES_ONE :
          (writes > WRITES_ALL) ? WRITES_ALL[WRITES_W-1:0] : writes[WRITES_W-1:0];
      wire unused_entries = &{1'b0, csr_part_entries[g*REG_W+READS_LSB+READS_FIELD_W+:WRITES_LSB-READS_FIELD_W],
          csr_part_entries[g*REG_W+WRITES_LSB+WRITES_FIELD_W+:REG_W-WRITES_LSB-WRITES_FIELD_W]};
    end
  endgenerate

  // exclusive accesses are performed as normal ones and answered okay
  wire unused_lock = s_arlock ^ s_awlock;

  // read side
  wire rob_free_valid;
  wire [ROB_W-1:0] rob_free_idx;
  wire alloc_fire;
  wire [AXI_ID_W-1:0] alloc_id;
  wire [SPLIT_BURSTS-1:0] alloc_slot;
  wire [SPLIT_BURSTS*AXI_ID_W-1:0] slot_ids;
  wire [SPLIT_BURSTS-1:0] slot_load;
  wire [7:0] alloc_beats;
  wire alloc_last;
  wire [1:0] alloc_resp;
  wire [LA_W-1:0] alloc_addr;
  wire [PART_W-1:0] alloc_part;
  wire alloc_pipe;
  wire alloc_held;
  wire retry_valid;
  wire [LA_W-1:0] retry_addr;
  wire [PART_W-1:0] retry_part;
  wire retry_pipe;
  wire [ROB_W-1:0] retry_idx;
  wire retry_fire;
  wire [PARTS-1:0] rob_full_kept;
  wire [PARTS-1:0] rob_full_grown;

  fl_axs_rsplit #(
      .BUILD(BUILD),
      .SLICE(SLICE)
  ) u_rsplit (
      .clk(clk),
      .rst_n(rst_n),
      .port_ready(port_ready),
      .s_arvalid(s_arvalid),
      .s_arready(s_arready),
      .s_arid(s_arid),
      .s_araddr(s_araddr),
      .s_arlen(s_arlen),
      .s_arsize(s_arsize),
      .s_arburst(s_arburst),
      .s_aruser(s_aruser),
      .axs_rd_valid(axs_rd_valid),
      .tag_rd_ready(tag_rd_ready),
      .axs_rd_addr(axs_rd_addr),
      .axs_rd_part(axs_rd_part),
      .axs_rd_rob(axs_rd_rob),
      .rob_free_valid(rob_free_valid),
      .rob_free_idx(rob_free_idx),
      .alloc_fire(alloc_fire),
      .alloc_id(alloc_id),
      .alloc_slot(alloc_slot),
      .slot_ids(slot_ids),
      .slot_load(slot_load),
      .alloc_beats(alloc_beats),
      .alloc_last(alloc_last),
      .alloc_resp(alloc_resp),
      .alloc_addr(alloc_addr),
      .alloc_part(alloc_part),
      .alloc_pipe(alloc_pipe),
      .alloc_held(alloc_held),
      .quota_wait(quota_wait_q),
      .rob_full_kept(rob_full_kept),
      .rob_full_grown(rob_full_grown),
      .retry_valid(retry_valid),
      .retry_addr(retry_addr),
      .retry_part(retry_part),
      .retry_pipe(retry_pipe),
      .retry_idx(retry_idx),
      .retry_fire(retry_fire),
      .ar_misroute(ar_misroute)
  );

  fl_axs_rob #(
      .BUILD(BUILD)
  ) u_rob (
      .clk(clk),
      .rst_n(rst_n),
      .rob_free_valid(rob_free_valid),
      .rob_free_idx(rob_free_idx),
      .alloc_fire(alloc_fire),
      .alloc_id(alloc_id),
      .alloc_slot(alloc_slot),
      .slot_ids(slot_ids),
      .slot_load(slot_load),
      .slot_load_id(s_arid),
      .alloc_beats(alloc_beats),
      .alloc_last(alloc_last),
      .alloc_resp(alloc_resp),
      .alloc_addr(alloc_addr),
      .alloc_part(alloc_part),
      .alloc_pipe(alloc_pipe),
      .alloc_held(alloc_held),
      .retry_valid(retry_valid),
      .retry_addr(retry_addr),
      .retry_part(retry_part),
      .retry_pipe(retry_pipe),
      .retry_idx(retry_idx),
      .retry_fire(retry_fire),
      .tag_rans_valid(tag_rans_valid),
      .tag_rans_rob(tag_rans_rob),
      .tag_rans_kind(tag_rans_kind),
      .tag_rans_resp(tag_rans_resp),
      .tag_rans_wake(tag_rans_wake),
      .tag_rans_now(tag_rans_now),
      .tag_rans_quota(tag_rans_quota),
      .msh_free_evt(msh_free_q),
      .wbb_free_evt(wbb_free_q),
      .wbb_prev_evt(wbb_prev_q),
      .wake_part(wake_part_q),
      .quota_wait(quota_wait_q),
      .quota_wait_next(quota_wait_d),
      .rob_quota_part(rob_quota_part),
      .rob_mshr_part(rob_mshr_part),
      .read_limit(read_limit),
      .rob_full_kept(rob_full_kept),
      .rob_full_grown(rob_full_grown),
      .dat_rret_valid(dat_rret_valid),
      .axs_dret_ready(axs_dret_ready),
      .dat_rret_rob(dat_rret_rob),
      .dat_rret_data(dat_rret_data),
      .dat_rret_resp(dat_rret_resp),
      .msh_rret_valid(msh_rret_valid),
      .axs_mret_ready(axs_mret_ready),
      .msh_rret_rob(msh_rret_rob),
      .msh_rret_data(msh_rret_data),
      .msh_rret_resp(msh_rret_resp),
      .s_rvalid(s_rvalid),
      .s_rready(s_rready),
      .s_rid(s_rid),
      .s_rdata(s_rdata),
      .s_rresp(s_rresp),
      .s_rlast(s_rlast)
  );

  // write side
  fl_axs_wr #(
      .BUILD(BUILD),
      .SLICE(SLICE)
  ) u_wr (
      .clk(clk),
      .rst_n(rst_n),
      .port_ready(port_ready),
      .s_awvalid(s_awvalid),
      .s_awready(s_awready),
      .s_awid(s_awid),
      .s_awaddr(s_awaddr),
      .s_awlen(s_awlen),
      .s_awsize(s_awsize),
      .s_awburst(s_awburst),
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
      .axs_wr_valid(axs_wr_valid),
      .tag_wr_ready(tag_wr_ready),
      .axs_wr_addr(axs_wr_addr),
      .axs_wr_part(axs_wr_part),
      .axs_wr_wdb(axs_wr_wdb),
      .axs_wr_full(axs_wr_full),
      .tag_wdb_rd_en(tag_wdb_rd_en),
      .tag_wdb_rd_idx(tag_wdb_rd_idx),
      .axs_wdb_rd_data(axs_wdb_rd_data),
      .axs_wdb_rd_strb(axs_wdb_rd_strb),
      .tag_wans_valid(tag_wans_valid),
      .tag_wans_wdb(tag_wans_wdb),
      .tag_wans_kind(tag_wans_kind),
      .tag_wans_resp(tag_wans_resp),
      .tag_wans_wake(tag_wans_wake),
      .tag_wans_now(tag_wans_now),
      .tag_wans_quota(tag_wans_quota),
      .msh_wdone_valid(msh_wdone_valid),
      .msh_wdone_wdb(msh_wdone_wdb),
      .msh_wdone_resp(msh_wdone_resp),
      .msh_free_evt(msh_free_q),
      .wbb_free_evt(wbb_free_q),
      .wbb_prev_evt(wbb_prev_q),
      .wake_part(wake_part_q),
      .quota_wait(quota_wait_q),
      .wr_quota_part(wr_quota_part),
      .wr_mshr_part(wr_mshr_part),
      .write_limit(write_limit),
      .aw_misroute(aw_misroute)
  );

endmodule
