// the checker samples rst_n in its disable condition beside the design's asynchronous use
/* verilator lint_off SYNCASYNCNET */
module fl_thr_chk #(
    parameter integer BUILD = 0
) (
    clk,
    rst_n,
    thr_level,
    restart_vec,
    close_vec,
    pend_vec,
    div_state_q,
    div_part_q,
    div_write,
    thr_mon_valid,
    thr_mon_part,
    thr_mon_level
);
  `include "fl_params.vh"

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_DIV = 3'd1;
  localparam logic [2:0] ST_DECIDE = 3'd4;
  localparam int LOAD_TO_DECIDE = 18;
  localparam int WAIT_LIMIT = 28 * PARTS;

  input logic clk;
  input logic rst_n;
  input logic [PARTS*LEVEL_W-1:0] thr_level;
  input logic [PARTS-1:0] restart_vec;
  input logic [PARTS-1:0] close_vec;
  input logic [PARTS-1:0] pend_vec;
  input logic [2:0] div_state_q;
  input logic [PART_W-1:0] div_part_q;
  input logic div_write;
  input logic thr_mon_valid;
  input logic [PART_W-1:0] thr_mon_part;
  input logic [LEVEL_W-1:0] thr_mon_level;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // levels in 0..5, one step per computation, other changes only by a restart
  logic level_high;
  logic bad_step;
  logic [PARTS*LEVEL_W-1:0] level_prev;
  logic [PARTS-1:0] restart_prev;
  logic write_prev;
  logic [PART_W-1:0] part_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_prev <= '0;
      restart_prev <= '1;
      write_prev <= 1'b0;
      part_prev <= '0;
    end else begin
      level_prev <= thr_level;
      restart_prev <= restart_vec;
      write_prev <= div_write;
      part_prev <= div_part_q;
    end
  end

  always_comb begin
    level_high = 1'b0;
    bad_step   = 1'b0;
    for (int p = 0; p < PARTS; p++) begin
      int level_now, level_before;
      level_now = int'(thr_level[p*LEVEL_W+:LEVEL_W]);
      level_before = int'(level_prev[p*LEVEL_W+:LEVEL_W]);
      if (level_now > LEVEL_MAX) level_high = 1'b1;
      if (!restart_prev[p] && level_now != level_before) begin
        if (!(write_prev && int'(part_prev) == p)) bad_step = 1'b1;
        if (level_now > level_before + 1 || level_before > level_now + 1) bad_step = 1'b1;
      end
    end
  end

  a_level_range :
  assert property (!level_high);
  a_level_step :
  assert property (!bad_step);
  a_mon_level :
  assert property (thr_mon_valid |-> int'(thr_mon_level) <= LEVEL_MAX && int'(thr_mon_part) < PARTS);

  // divider: one partition per computation, fixed length, monitor right after the write
  a_div_state :
  assert property (div_state_q <= ST_DECIDE);
  a_div_part_held :
  assert property (div_state_q != ST_IDLE && $past(div_state_q) != ST_IDLE |-> $stable(div_part_q));
  a_div_length :
  assert property (div_state_q == ST_DIV && $past(
      div_state_q
  ) == ST_IDLE |-> ##LOAD_TO_DECIDE div_state_q == ST_DECIDE);
  a_div_write :
  assert property (div_write |-> div_state_q == ST_DECIDE);
  a_mon_after_write :
  assert property (thr_mon_valid == $past(div_write));
  a_mon_part :
  assert property (thr_mon_valid |-> thr_mon_part == $past(div_part_q));

  // a close is computed before the partition closes again, and within its bound
  a_no_overrun :
  assert property (|(close_vec & pend_vec) == 1'b0);

  int   wait_cycles[PARTS];
  logic wait_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (wait_cycles[p]) wait_cycles[p] <= 0;
    end else begin
      foreach (wait_cycles[p]) wait_cycles[p] <= pend_vec[p] ? wait_cycles[p] + 1 : 0;
    end
  end

  always_comb begin
    wait_late = 1'b0;
    foreach (wait_cycles[p]) if (wait_cycles[p] > WAIT_LIMIT) wait_late = 1'b1;
  end

  a_wait_bound :
  assert property (!wait_late);
endmodule

bind fl_thr fl_thr_chk #(
    .BUILD(BUILD)
) u_fl_thr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .thr_level(thr_level),
    .restart_vec(restart_vec),
    .close_vec(close_vec),
    .pend_vec(pend_vec),
    .div_state_q(div_state_q),
    .div_part_q(div_part_q),
    .div_write(div_write),
    .thr_mon_valid(thr_mon_valid),
    .thr_mon_part(thr_mon_part),
    .thr_mon_level(thr_mon_level)
);
