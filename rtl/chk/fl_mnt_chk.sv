module fl_mnt_chk #(
    parameter integer BUILD = 0
) (
    clk,
    rst_n,
    mnt_init_start,
    tag_init_done,
    mnt_ready,
    csr_mnt_start,
    mnt_busy,
    mnt_done,
    mnt_csr_busy,
    mnt_csr_done,
    mnt_drain,
    mnt_snap,
    mnt_hold,
    wbb_snap_busy,
    mem_snap_busy,
    mnt_req_valid,
    tag_mreq_ready,
    mnt_req_op,
    mnt_req_addr,
    mnt_req_set,
    mnt_req_way,
    tag_mans_valid,
    tag_mans_retry,
    mnt_out_q,
    mnt_flight_count,
    mnt_retry_count,
    mnt_left_q,
    mnt_take_scrub,
    mnt_take_gen,
    mnt_gen_can,
    rng_start,
    mnt_rng_active,
    top_maint_done
);
  `include "fl_params.vh"
  `include "fl_defs.vh"

  localparam integer PIPE_CAP = 4;
  localparam integer OUT_W = 3;
  localparam integer LEFT_W = 4;

  input logic clk;
  input logic rst_n;
  input logic mnt_init_start;
  input logic [PIPES-1:0] tag_init_done;
  input logic mnt_ready;
  input logic csr_mnt_start;
  input logic mnt_busy;
  input logic mnt_done;
  input logic mnt_csr_busy;
  input logic mnt_csr_done;
  input logic mnt_drain;
  input logic mnt_snap;
  input logic mnt_hold;
  input logic wbb_snap_busy;
  input logic mem_snap_busy;
  input logic [PIPES-1:0] mnt_req_valid;
  input logic [PIPES-1:0] tag_mreq_ready;
  input logic [MOP_W-1:0] mnt_req_op;
  input logic [LA_W-1:0] mnt_req_addr;
  input logic [SET_W-1:0] mnt_req_set;
  input logic [WAY_W-1:0] mnt_req_way;
  input logic [PIPES-1:0] tag_mans_valid;
  input logic [PIPES-1:0] tag_mans_retry;
  input logic [PIPES*OUT_W-1:0] mnt_out_q;
  input logic [PIPES*OUT_W-1:0] mnt_flight_count;
  input logic [PIPES*OUT_W-1:0] mnt_retry_count;
  input logic rng_start;
  input logic mnt_rng_active;
  input logic top_maint_done;
  input logic [LEFT_W-1:0] mnt_left_q;
  input logic mnt_take_scrub;
  input logic mnt_take_gen;
  input logic mnt_gen_can;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire [PIPES-1:0] fire = mnt_req_valid & tag_mreq_ready;

  // initialization
  int unsigned init_pulses;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) init_pulses <= 0;
    else if (mnt_init_start) init_pulses <= init_pulses + 1;
  end
  a_init_once :
  assert property (mnt_init_start |-> init_pulses == 0);
  a_ready_stays :
  assert property (mnt_ready |=> mnt_ready);
  a_ready_after_init :
  assert property ($rose(mnt_ready) |-> $past(&tag_init_done));
  a_no_request_in_init :
  assert property (!mnt_ready |-> mnt_req_valid == '0);

  // request handshake: one pipe at a time, held until taken, on the pipe of its set
  a_one_pipe :
  assert property ($onehot0(mnt_req_valid));
  a_pipe_of_set :
  assert property (|mnt_req_valid |-> mnt_req_valid[mnt_req_set[0]]);
  a_hold :
  assert property (|(mnt_req_valid & ~tag_mreq_ready) |=> mnt_req_valid == $past(
      mnt_req_valid
  ) && $stable(
      {mnt_req_op, mnt_req_addr, mnt_req_set, mnt_req_way}
  ));
  a_op_known :
  assert property (|mnt_req_valid |-> mnt_req_op <= MOP_SCRUB_SET);
  a_walk_only_busy :
  assert property (|mnt_req_valid && mnt_req_op != MOP_SCRUB_SET |-> mnt_busy);

  // every request outstanding in a pipe is in exactly one place, within the cap
  for (genvar p = 0; p < PIPES; p++) begin : g_pipe
    wire [OUT_W-1:0] out = mnt_out_q[p*OUT_W+:OUT_W];
    wire [OUT_W-1:0] flight = mnt_flight_count[p*OUT_W+:OUT_W];
    wire [OUT_W-1:0] retry = mnt_retry_count[p*OUT_W+:OUT_W];
    a_cap :
    assert property (out <= OUT_W'(PIPE_CAP));
    a_accounted :
    assert property (out == flight + retry + OUT_W'(mnt_req_valid[p]));
    a_answer_known :
    assert property (tag_mans_valid[p] |-> flight != 0);
    a_retry_with_answer :
    assert property (tag_mans_retry[p] |-> tag_mans_valid[p]);
    a_fire_room :
    assert property (fire[p] |-> flight < OUT_W'(PIPE_CAP) || tag_mans_valid[p]);
  end

  // completion: done only when the walk is over and every write-back has its response
  a_busy_done :
  assert property (mnt_busy == !mnt_done);
  a_drain_busy :
  assert property (mnt_drain |-> mnt_busy && mnt_left_q == 0);
  a_done_drained :
  assert property ($rose(
      mnt_done
  ) |-> $past(
      mnt_drain && !mnt_snap && !wbb_snap_busy && !mem_snap_busy
  ));
  a_snap_starts_drain :
  assert property ($rose(mnt_drain) |-> mnt_snap);
  a_hold_busy :
  assert property (mnt_hold |-> mnt_busy);
  a_snap_once :
  assert property (mnt_snap |-> mnt_drain ##1 !mnt_snap);
  a_start_busy :
  assert property (csr_mnt_start && mnt_done |=> mnt_busy);
  a_left_idle :
  assert property (mnt_done |-> mnt_left_q == 0);

  // the prefetcher sees a range from the third cycle after the command write until every
  // slice is done
  a_rng_start :
  assert property (rng_start && mnt_ready |-> ##2 mnt_rng_active);
  a_rng_end :
  assert property ($fell(mnt_rng_active) |-> top_maint_done);

  // a walk step that can issue waits behind at most one scrub step
  logic walk_owed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_owed_q <= 1'b0;
    else if (mnt_take_gen) walk_owed_q <= 1'b0;
    else if (mnt_take_scrub && mnt_gen_can) walk_owed_q <= 1'b1;
  end

  a_walk_turn :
  assert property (walk_owed_q && mnt_gen_can |-> !mnt_take_scrub);
  a_issue_one :
  assert property (!(mnt_take_scrub && mnt_take_gen));

  // the status copies for the register block
  a_csr_status :
  assert property (mnt_csr_busy == mnt_busy && mnt_csr_done == mnt_done);
endmodule

bind fl_mnt fl_mnt_chk #(
    .BUILD(BUILD)
) u_fl_mnt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .mnt_init_start(mnt_init_start),
    .tag_init_done(tag_init_done),
    .mnt_ready(mnt_ready),
    .csr_mnt_start(csr_mnt_start),
    .mnt_busy(mnt_busy),
    .mnt_done(mnt_done),
    .mnt_csr_busy(mnt_csr_busy),
    .mnt_csr_done(mnt_csr_done),
    .mnt_drain(mnt_drain),
    .mnt_snap(mnt_snap),
    .mnt_hold(mnt_hold),
    .wbb_snap_busy(wbb_snap_busy),
    .mem_snap_busy(mem_snap_busy),
    .mnt_req_valid(mnt_req_valid),
    .tag_mreq_ready(tag_mreq_ready),
    .mnt_req_op(mnt_req_op),
    .mnt_req_addr(mnt_req_addr),
    .mnt_req_set(mnt_req_set),
    .mnt_req_way(mnt_req_way),
    .tag_mans_valid(tag_mans_valid),
    .tag_mans_retry(tag_mans_retry),
    .mnt_out_q(mnt_out_q),
    .mnt_flight_count(mnt_flight_count),
    .mnt_retry_count(mnt_retry_count),
    .mnt_left_q(mnt_left_q),
    .mnt_take_scrub(mnt_take_scrub),
    .mnt_take_gen(mnt_take_gen),
    .mnt_gen_can(mnt_gen_can),
    .rng_start(mnt_start && (mnt_cmd_scope == FL_MAINT_SCOPE_RANGE) && !mnt_cmd_reserved && !mnt_cmd_empty),
    .mnt_rng_active(mnt_rng_active),
    .top_maint_done(top_maint_done)
);
