module fl_apb_port_chk #(
    parameter string NAME = "apb"
) (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,
    input logic        pready,
    input logic [31:0] prdata,
    input logic        pslverr
);
  import fl_chk_pkg::fail;

  a_sel_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({psel, penable}))
  else fail($sformatf("%s: X on PSEL or PENABLE", NAME));

  a_req_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel |-> !$isunknown({pwrite, paddr, pprot}) && (!pwrite || !$isunknown({pwdata, pstrb})))
  else fail($sformatf("%s: X in the request", NAME));

  // setup then access
  a_enable_with_sel :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else fail($sformatf("%s: PENABLE without PSEL", NAME));

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable)
  else fail($sformatf("%s: setup phase not followed by an access phase", NAME));

  a_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel && !penable |=> $stable({pwrite, paddr, pwdata, pstrb, pprot}))
  else fail($sformatf("%s: request changed between setup and access", NAME));

  a_wait_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel && penable && !pready |=> psel && penable && $stable({pwrite, paddr, pwdata, pstrb, pprot}))
  else fail($sformatf("%s: request changed during wait states", NAME));

  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |=> !penable)
  else fail($sformatf("%s: PENABLE held after the completing cycle", NAME));

  // completer side
  a_ready_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> !$isunknown(pready))
  else fail($sformatf("%s: X on PREADY in an access phase", NAME));

  a_resp_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   psel && penable && pready |-> !$isunknown(pslverr) && (pwrite || !$isunknown(prdata)))
  else fail($sformatf("%s: X on PSLVERR or PRDATA at completion", NAME));

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr && prdata == 32'h0)
  else fail($sformatf("%s: output high during reset", NAME));
endmodule
