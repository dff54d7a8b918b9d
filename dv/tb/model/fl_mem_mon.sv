module fl_mem_mon (
    clk,
    rst_n,
    m_awvalid,
    m_awready,
    m_awid,
    m_awaddr,
    m_bvalid,
    m_bready,
    m_bid,
    m_bresp,
    m_arvalid,
    m_arready,
    m_arid,
    m_araddr,
    m_rvalid,
    m_rready,
    m_rid,
    m_rresp
);
  parameter integer BUILD = 0;
  parameter integer SLICE = 0;

  `include "fl_params.vh"

  input wire clk;
  input wire rst_n;
  input wire m_awvalid;
  input wire m_awready;
  input wire [MEM_ID_W-1:0] m_awid;
  input wire [PA_W-1:0] m_awaddr;
  input wire m_bvalid;
  input wire m_bready;
  input wire [MEM_ID_W-1:0] m_bid;
  input wire [1:0] m_bresp;
  input wire m_arvalid;
  input wire m_arready;
  input wire [MEM_ID_W-1:0] m_arid;
  input wire [PA_W-1:0] m_araddr;
  input wire m_rvalid;
  input wire m_rready;
  input wire [MEM_ID_W-1:0] m_rid;
  input wire [1:0] m_rresp;

  longint cycle = 0;
  bit in_reset = 0;
  bit [47:0] rd_line[int];
  bit [47:0] wr_line[int];

  // the slice's own path, so monitors below it know their slice
  initial begin
    string p;
    int cut;
    p   = $sformatf("%m");
    cut = p.len();
    for (int i = 0; i < p.len(); i++) if (p[i] == ".") cut = i;
    fl_ref_pkg::register_slice(p.substr(0, cut - 1), SLICE);
  end

  function automatic void post(int kind, bit [47:0] line, bit [1:0] resp);
    fl_ref_pkg::fl_mon_ev e;
    e.kind  = kind;
    e.cycle = cycle;
    e.slice = SLICE;
    e.addr  = line;
    e.resp  = resp;
    fl_ref_pkg::post(e);
  endfunction

  always @(posedge clk) begin
    if ((rst_n !== 1'b1) != in_reset) begin
      fl_ref_pkg::fl_mon_ev e;
      in_reset = (rst_n !== 1'b1);
      e.kind = fl_ref_pkg::EV_RESET;
      e.cycle = cycle;
      e.slice = SLICE;
      e.rst = in_reset;
      fl_ref_pkg::post(e);
      rd_line.delete();
      wr_line.delete();
    end
    if (rst_n === 1'b1) begin
      if (m_arvalid === 1'b1 && m_arready === 1'b1) begin
        rd_line[int'(m_arid)] = 48'(m_araddr) >> 6;
        post(fl_ref_pkg::EV_MEM_AR, 48'(m_araddr) >> 6, 2'd0);
      end
      if (m_rvalid === 1'b1 && m_rready === 1'b1 && rd_line.exists(int'(m_rid))) begin
        post(fl_ref_pkg::EV_MEM_R, rd_line[int'(m_rid)], m_rresp);
        rd_line.delete(int'(m_rid));
      end
      if (m_awvalid === 1'b1 && m_awready === 1'b1) begin
        wr_line[int'(m_awid)] = 48'(m_awaddr) >> 6;
        post(fl_ref_pkg::EV_MEM_AW, 48'(m_awaddr) >> 6, 2'd0);
      end
      if (m_bvalid === 1'b1 && m_bready === 1'b1 && wr_line.exists(int'(m_bid))) begin
        post(fl_ref_pkg::EV_MEM_B, wr_line[int'(m_bid)], m_bresp);
        wr_line.delete(int'(m_bid));
      end
    end
    cycle++;
  end

  always @(negedge clk) fl_ref_pkg::drain();
endmodule
