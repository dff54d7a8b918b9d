module fl_msh_tgt (
    clk,
    tgt_wen,
    tgt_widx,
    tgt_wslot,
    tgt_wdata,
    tgt_ren,
    tgt_raddr,
    tgt_rdata
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  localparam integer TIDX_W = (ROB_W > WDB_W) ? ROB_W : WDB_W;
  localparam integer TGT_ENT_W = TIDX_W + 1;
  localparam integer TLIST_W = TARGETS * TGT_ENT_W;

  input wire clk;

  // one target per pipe at commit, into its own slot
  input wire [PIPES-1:0] tgt_wen;
  input wire [PIPES*MSHR_W-1:0] tgt_widx;
  input wire [PIPES*TGT_W-1:0] tgt_wslot;
  input wire [PIPES*TGT_ENT_W-1:0] tgt_wdata;

  // whole lists at answer start, one row per pipe
  input wire tgt_ren;
  input wire [MSHR_W-1:0] tgt_raddr;
  output wire [PIPES*TLIST_W-1:0] tgt_rdata;

  // a line maps to one pipe, so each pipe writes only the rows of its own entries
  genvar g;
  generate
    for (g = 0; g < PIPES; g = g + 1) begin : g_pipe
      wire [TARGETS-1:0] slot_mask = {{(TARGETS - 1) {1'b0}}, 1'b1} << tgt_wslot[g*TGT_W+:TGT_W];

      fl_ram_1r1w #(
          .DEPTH (MSHRS),
          .WIDTH (TLIST_W),
          .MASK_W(TARGETS)
      ) u_list (
          .clk  (clk),
          .wen  (tgt_wen[g]),
          .waddr(tgt_widx[g*MSHR_W+:MSHR_W]),
          .wdata({slot_mask, {TARGETS{tgt_wdata[g*TGT_ENT_W+:TGT_ENT_W]}}}),
          .ren  (tgt_ren),
          .raddr(tgt_raddr),
          .rdata(tgt_rdata[g*TLIST_W+:TLIST_W])
      );
    end
  endgenerate

endmodule
