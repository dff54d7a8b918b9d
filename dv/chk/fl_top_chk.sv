module fl_top_chk (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    pready,
    prdata,
    pslverr,
    irq_error,
    irq_maint,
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
    m_rlast
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"

  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  input wire [15:0] paddr;
  input wire [31:0] pwdata;
  input wire [3:0] pstrb;
  input wire [2:0] pprot;
  input wire pready;
  input wire [31:0] prdata;
  input wire pslverr;
  input wire irq_error;
  input wire irq_maint;
  input wire [SLICES-1:0] s_awvalid;
  input wire [SLICES-1:0] s_awready;
  input wire [SLICES*AXI_ID_W-1:0] s_awid;
  input wire [SLICES*PA_W-1:0] s_awaddr;
  input wire [SLICES*8-1:0] s_awlen;
  input wire [SLICES*3-1:0] s_awsize;
  input wire [SLICES*2-1:0] s_awburst;
  input wire [SLICES-1:0] s_awlock;
  input wire [SLICES*AXI_USER_W-1:0] s_awuser;
  input wire [SLICES-1:0] s_wvalid;
  input wire [SLICES-1:0] s_wready;
  input wire [SLICES*DATA_W-1:0] s_wdata;
  input wire [SLICES*STRB_W-1:0] s_wstrb;
  input wire [SLICES-1:0] s_wlast;
  input wire [SLICES-1:0] s_bvalid;
  input wire [SLICES-1:0] s_bready;
  input wire [SLICES*AXI_ID_W-1:0] s_bid;
  input wire [SLICES*2-1:0] s_bresp;
  input wire [SLICES-1:0] s_arvalid;
  input wire [SLICES-1:0] s_arready;
  input wire [SLICES*AXI_ID_W-1:0] s_arid;
  input wire [SLICES*PA_W-1:0] s_araddr;
  input wire [SLICES*8-1:0] s_arlen;
  input wire [SLICES*3-1:0] s_arsize;
  input wire [SLICES*2-1:0] s_arburst;
  input wire [SLICES-1:0] s_arlock;
  input wire [SLICES*AXI_USER_W-1:0] s_aruser;
  input wire [SLICES-1:0] s_rvalid;
  input wire [SLICES-1:0] s_rready;
  input wire [SLICES*AXI_ID_W-1:0] s_rid;
  input wire [SLICES*DATA_W-1:0] s_rdata;
  input wire [SLICES*2-1:0] s_rresp;
  input wire [SLICES-1:0] s_rlast;
  input wire [SLICES-1:0] m_awvalid;
  input wire [SLICES-1:0] m_awready;
  input wire [SLICES*MEM_ID_W-1:0] m_awid;
  input wire [SLICES*PA_W-1:0] m_awaddr;
  input wire [SLICES*8-1:0] m_awlen;
  input wire [SLICES*3-1:0] m_awsize;
  input wire [SLICES*2-1:0] m_awburst;
  input wire [SLICES-1:0] m_wvalid;
  input wire [SLICES-1:0] m_wready;
  input wire [SLICES*DATA_W-1:0] m_wdata;
  input wire [SLICES*STRB_W-1:0] m_wstrb;
  input wire [SLICES-1:0] m_wlast;
  input wire [SLICES-1:0] m_bvalid;
  input wire [SLICES-1:0] m_bready;
  input wire [SLICES*MEM_ID_W-1:0] m_bid;
  input wire [SLICES*2-1:0] m_bresp;
  input wire [SLICES-1:0] m_arvalid;
  input wire [SLICES-1:0] m_arready;
  input wire [SLICES*MEM_ID_W-1:0] m_arid;
  input wire [SLICES*PA_W-1:0] m_araddr;
  input wire [SLICES*8-1:0] m_arlen;
  input wire [SLICES*3-1:0] m_arsize;
  input wire [SLICES*2-1:0] m_arburst;
  input wire [SLICES-1:0] m_rvalid;
  input wire [SLICES-1:0] m_rready;
  input wire [SLICES*MEM_ID_W-1:0] m_rid;
  input wire [SLICES*DATA_W-1:0] m_rdata;
  input wire [SLICES*2-1:0] m_rresp;
  input wire [SLICES-1:0] m_rlast;

  import fl_chk_pkg::fail;

  fl_apb_port_chk u_apb_chk (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr)
  );

  // as in fl_axi_chk, the first clock edge clears flops a random start left set
  bit clocked = 1'b0;
  always @(posedge clk) clocked <= 1'b1;

  a_irq_reset :
  assert property (@(posedge clk) !rst_n && clocked |-> !irq_error && !irq_maint)
  else fail("interrupt high during reset");

  a_irq_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({irq_error, irq_maint}))
  else fail("X on an interrupt");

  for (genvar s = 0; s < SLICES; s++) begin : g_slice
    fl_axi_chk #(
        .NAME("slave port"),
        .INDEX(s),
        .ID_W(AXI_ID_W),
        .ADDR_W(PA_W),
        .USER_W(AXI_USER_W),
        .DUT_SLAVE(1'b1)
    ) u_s_chk (
        .clk(clk),
        .rst_n(rst_n),
        .awvalid(s_awvalid[s]),
        .awready(s_awready[s]),
        .awid(s_awid[s*AXI_ID_W+:AXI_ID_W]),
        .awaddr(s_awaddr[s*PA_W+:PA_W]),
        .awlen(s_awlen[s*8+:8]),
        .awsize(s_awsize[s*3+:3]),
        .awburst(s_awburst[s*2+:2]),
        .awlock(s_awlock[s]),
        .awuser(s_awuser[s*AXI_USER_W+:AXI_USER_W]),
        .wvalid(s_wvalid[s]),
        .wready(s_wready[s]),
        .wdata(s_wdata[s*DATA_W+:DATA_W]),
        .wstrb(s_wstrb[s*STRB_W+:STRB_W]),
        .wlast(s_wlast[s]),
        .bvalid(s_bvalid[s]),
        .bready(s_bready[s]),
        .bid(s_bid[s*AXI_ID_W+:AXI_ID_W]),
        .bresp(s_bresp[s*2+:2]),
        .arvalid(s_arvalid[s]),
        .arready(s_arready[s]),
        .arid(s_arid[s*AXI_ID_W+:AXI_ID_W]),
        .araddr(s_araddr[s*PA_W+:PA_W]),
        .arlen(s_arlen[s*8+:8]),
        .arsize(s_arsize[s*3+:3]),
        .arburst(s_arburst[s*2+:2]),
        .arlock(s_arlock[s]),
        .aruser(s_aruser[s*AXI_USER_W+:AXI_USER_W]),
        .rvalid(s_rvalid[s]),
        .rready(s_rready[s]),
        .rid(s_rid[s*AXI_ID_W+:AXI_ID_W]),
        .rdata(s_rdata[s*DATA_W+:DATA_W]),
        .rresp(s_rresp[s*2+:2]),
        .rlast(s_rlast[s])
    );

    fl_axi_chk #(
        .NAME("memory port"),
        .INDEX(s),
        .ID_W(MEM_ID_W),
        .ADDR_W(PA_W),
        .USER_W(1),
        .DUT_SLAVE(1'b0)
    ) u_m_chk (
        .clk(clk),
        .rst_n(rst_n),
        .awvalid(m_awvalid[s]),
        .awready(m_awready[s]),
        .awid(m_awid[s*MEM_ID_W+:MEM_ID_W]),
        .awaddr(m_awaddr[s*PA_W+:PA_W]),
        .awlen(m_awlen[s*8+:8]),
        .awsize(m_awsize[s*3+:3]),
        .awburst(m_awburst[s*2+:2]),
        .awlock(1'b0),
        .awuser(1'b0),
        .wvalid(m_wvalid[s]),
        .wready(m_wready[s]),
        .wdata(m_wdata[s*DATA_W+:DATA_W]),
        .wstrb(m_wstrb[s*STRB_W+:STRB_W]),
        .wlast(m_wlast[s]),
        .bvalid(m_bvalid[s]),
        .bready(m_bready[s]),
        .bid(m_bid[s*MEM_ID_W+:MEM_ID_W]),
        .bresp(m_bresp[s*2+:2]),
        .arvalid(m_arvalid[s]),
        .arready(m_arready[s]),
        .arid(m_arid[s*MEM_ID_W+:MEM_ID_W]),
        .araddr(m_araddr[s*PA_W+:PA_W]),
        .arlen(m_arlen[s*8+:8]),
        .arsize(m_arsize[s*3+:3]),
        .arburst(m_arburst[s*2+:2]),
        .arlock(1'b0),
        .aruser(1'b0),
        .rvalid(m_rvalid[s]),
        .rready(m_rready[s]),
        .rid(m_rid[s*MEM_ID_W+:MEM_ID_W]),
        .rdata(m_rdata[s*DATA_W+:DATA_W]),
        .rresp(m_rresp[s*2+:2]),
        .rlast(m_rlast[s])
    );
  end
endmodule

`ifdef FL_NETLIST
bind fl_top fl_top_chk #(.BUILD(`FL_BUILD)) u_top_chk (.*);
`else
bind fl_top fl_top_chk #(.BUILD(BUILD)) u_top_chk (.*);
`endif
