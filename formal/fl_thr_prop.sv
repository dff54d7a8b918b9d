module fl_thr_prop #(
    parameter integer BUILD = 0
) (
    clk,
    rst_n,
    thr_level,
    restart_vec,
    close_vec,
    div_write,
    div_part_q,
    thr_mon_valid,
    thr_mon_level
);
  `include "fl_params.vh"

  input logic clk;
  input logic rst_n;
  input logic [PARTS*LEVEL_W-1:0] thr_level;
  input logic [PARTS-1:0] restart_vec;
  input logic [PARTS-1:0] close_vec;
  input logic div_write;
  input logic [PART_W-1:0] div_part_q;
  input logic thr_mon_valid;
  input logic [LEVEL_W-1:0] thr_mon_level;

`ifdef FORMAL
  // reset in the first cycle only
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  m_reset :
  assume property (@(posedge clk) disable iff (1'b0) rst_n == !init_q);
`endif

  // history of the previous cycle
  logic [PARTS*LEVEL_W-1:0] level_prev_q;
  logic [PARTS-1:0] restart_prev_q;
  logic [PARTS-1:0] write_prev_q;
  logic [PARTS-1:0] computed_q;
  logic [PARTS-1:0] write_now;

  always_comb begin
    for (int p = 0; p < PARTS; p++) write_now[p] = div_write && (div_part_q == p[PART_W-1:0]);
  end

  // computed_q: a level write has been made since the partition's last close
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_prev_q <= {PARTS{3'd3}};
      restart_prev_q <= '1;
      write_prev_q <= '0;
      computed_q <= '0;
    end else begin
      level_prev_q <= thr_level;
      restart_prev_q <= restart_vec;
      write_prev_q <= write_now;
      computed_q <= (computed_q | write_now) & ~close_vec & ~restart_vec;
    end
  end

  logic [PARTS-1:0] range_ok;
  logic [PARTS-1:0] step_ok;
  logic [PARTS-1:0] once_ok;

  always_comb begin
    for (int p = 0; p < PARTS; p++) begin
      logic [LEVEL_W-1:0] level_now, level_before;
      level_now = thr_level[p*LEVEL_W+:LEVEL_W];
      level_before = level_prev_q[p*LEVEL_W+:LEVEL_W];
      range_ok[p] = level_now <= LEVEL_MAX[LEVEL_W-1:0];
      step_ok[p] = restart_prev_q[p] || (level_now == level_before) ||
          (write_prev_q[p] && ((level_now == level_before + 3'd1) || (level_before == level_now + 3'd1)));
      once_ok[p] = !(write_now[p] && computed_q[p]);
    end
  end

  // one-expression forms, proved
  p_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) &range_ok);
  p_level_step :
  assert property (@(posedge clk) disable iff (!rst_n) &step_ok);
  p_level_once :
  assert property (@(posedge clk) disable iff (!rst_n) &once_ok);
  p_mon_range :
  assert property (@(posedge clk) disable iff (!rst_n) !thr_mon_valid || thr_mon_level <= LEVEL_MAX[LEVEL_W-1:0]);

`ifndef FORMAL
  // concurrent forms for simulation
  for (genvar p = 0; p < PARTS; p++) begin : g_sva
    s_level_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        thr_level[p*LEVEL_W+:LEVEL_W] <= LEVEL_MAX);
    s_level_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        !restart_vec[p] && !write_now[p] |=> $stable(thr_level[p*LEVEL_W+:LEVEL_W]));
    s_level_one :
    assert property (@(posedge clk) disable iff (!rst_n)
        !restart_vec[p] && write_now[p] |=>
        thr_level[p*LEVEL_W+:LEVEL_W] - $past(thr_level[p*LEVEL_W+:LEVEL_W]) inside {3'd0, 3'd1, 3'd7});
    s_level_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_now[p] |=> !write_now[p] until (close_vec[p] || restart_vec[p]));
  end
`endif

endmodule

bind fl_thr fl_thr_prop #(
    .BUILD(BUILD)
) u_fl_thr_prop (
    .clk(clk),
    .rst_n(rst_n),
    .thr_level(thr_level),
    .restart_vec(restart_vec),
    .close_vec(close_vec),
    .div_write(div_write),
    .div_part_q(div_part_q),
    .thr_mon_valid(thr_mon_valid),
    .thr_mon_level(thr_mon_level)
);
