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
    wbb_count,
    mnt_drain,
    csr_drain_cfg,
    mem_wb_done,
    mem_wb_done_part,
    mem_wr_idle,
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
  input wire [WBB_CNT_W-1:0] wbb_count;
  input wire mnt_drain;
  input wire [REG_W-1:0] csr_drain_cfg;

  // completion and errors
  output wire mem_wb_done;
  output wire [PART_W-1:0] mem_wb_done_part;
  output wire mem_wr_idle;
  output wire mem_err_valid;
  output wire [ERR_W-1:0] mem_err_code;
  output wire [LA_W-1:0] mem_err_info;


endmodule
