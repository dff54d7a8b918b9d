module fl_release_mon #(
    parameter integer BUILD = 0,
    parameter integer SLICE = 0
) (
    clk,
    rst_n,
    msh_rel_evt,
    msh_rel_part,
    msh_live
);
  `include "fl_params.vh"

  input logic clk;
  input logic rst_n;
  input logic msh_rel_evt;
  input logic [PART_W-1:0] msh_rel_part;
  input logic [MSHRS-1:0] msh_live;

  longint cycle = 0;

  // counted as the commit monitor counts, so the release and the live entries sampled at edge k are
  // those of the commit whose record carries cycle k + 1
  always @(posedge clk) begin
    if (fl_tb_pkg::log_releases) fl_tb_pkg::live_count[SLICE][cycle] = $countones(msh_live);
    if (fl_tb_pkg::log_releases && rst_n === 1'b1 && msh_rel_evt === 1'b1) begin
      fl_tb_pkg::release_t r;
      r.slice = SLICE;
      r.part = int'(msh_rel_part);
      r.cycle = cycle;
      fl_tb_pkg::releases.push_back(r);
    end
    cycle++;
  end
endmodule

`ifndef FL_NETLIST
bind fl_slice fl_release_mon #(
    .BUILD(BUILD),
    .SLICE(SLICE)
) u_release_mon (
    .clk(clk),
    .rst_n(rst_n),
    .msh_rel_evt(msh_rel_evt),
    .msh_rel_part(msh_rel_part),
    .msh_live(u_msh.u_ent.ent_live_q)
);
`endif
