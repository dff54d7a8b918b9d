module fl_thr_mon (
    clk,
    rst_n,
    thr_mon_valid,
    thr_mon_part,
    thr_mon_level,
    thr_mon_reuse,
    thr_mon_avg,
    thr_mon_max,
    thr_mon_phase
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"

  input wire clk;
  input wire rst_n;
  input wire thr_mon_valid;
  input wire [PART_W-1:0] thr_mon_part;
  input wire [LEVEL_W-1:0] thr_mon_level;
  input wire [CNT16_W-1:0] thr_mon_reuse;
  input wire [CNT16_W-1:0] thr_mon_avg;
  input wire [CNT16_W-1:0] thr_mon_max;
  input wire thr_mon_phase;

  longint cycle = 0;
  int slice = -1;
  string path;

  initial path = $sformatf("%m");

  always @(posedge clk) begin
    fl_ref_pkg::fl_mon_ev e;
    if (slice < 0) slice = fl_ref_pkg::slice_of_path(path);
    if (rst_n === 1'b1 && thr_mon_valid === 1'b1) begin
      e.kind  = fl_ref_pkg::EV_THR;
      e.cycle = cycle;
      e.slice = slice;
      e.part  = int'(thr_mon_part);
      e.level = int'(thr_mon_level);
      e.raw   = int'(thr_mon_reuse);
      e.avg   = int'(thr_mon_avg);
      e.max   = int'(thr_mon_max);
      e.phase = thr_mon_phase;
      fl_ref_pkg::post(e);
    end
    cycle++;
  end

  always @(negedge clk) fl_ref_pkg::drain();
endmodule
