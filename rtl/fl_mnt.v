module fl_mnt (
    clk,
    rst_n,
    mnt_init_start,
    tag_init_done,
    mnt_ready,
    csr_mnt_start,
    csr_mnt_cmd,
    csr_mnt_arg0,
    csr_mnt_arg1,
    csr_mnt_arg2,
    csr_scrub_cfg,
    mnt_busy,
    mnt_done,
    mnt_csr_busy,
    mnt_csr_done,
    top_maint_done,
    mnt_wb_err,
    mem_err_valid,
    mnt_req_valid,
    tag_mreq_ready,
    mnt_req_op,
    mnt_req_addr,
    mnt_req_set,
    mnt_req_way,
    mnt_req_part,
    mnt_req_part_only,
    tag_mans_valid,
    tag_mans_retry,
    mnt_drain,
    mnt_snap,
    mnt_hold,
    wbb_snap_busy,
    mem_snap_busy,
    mnt_rng_active,
    mnt_rng_base,
    mnt_rng_limit
);
  parameter integer BUILD = 0;
  parameter integer SLICE = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  input wire clk;
  input wire rst_n;

  // initialization
  output wire mnt_init_start;
  input wire [PIPES-1:0] tag_init_done;
  output wire mnt_ready;

  // command from the registers
  input wire csr_mnt_start;
  input wire [REG_W-1:0] csr_mnt_cmd;
  input wire [REG_W-1:0] csr_mnt_arg0;
  input wire [REG_W-1:0] csr_mnt_arg1;
  input wire [REG_W-1:0] csr_mnt_arg2;
  input wire [REG_W-1:0] csr_scrub_cfg;
  output wire mnt_busy;
  output wire mnt_done;
  output wire mnt_csr_busy;
  output wire mnt_csr_done;
  input wire top_maint_done;
  output wire mnt_wb_err;
  input wire mem_err_valid;

  // requests into the tag pipes, valid one-hot by pipe
  output wire [PIPES-1:0] mnt_req_valid;
  input wire [PIPES-1:0] tag_mreq_ready;
  output wire [MOP_W-1:0] mnt_req_op;
  output wire [LA_W-1:0] mnt_req_addr;
  output wire [SET_W-1:0] mnt_req_set;
  output wire [WAY_W-1:0] mnt_req_way;
  output wire [PART_W-1:0] mnt_req_part;
  output wire mnt_req_part_only;
  input wire [PIPES-1:0] tag_mans_valid;
  input wire [PIPES-1:0] tag_mans_retry;

  // write-back drain: the write-backs buffered or outstanding when the walk ends are flagged
  output wire mnt_drain;
  output wire mnt_snap;
  output wire mnt_hold;
  input wire wbb_snap_busy;
  input wire mem_snap_busy;

  // range seen by the prefetcher
  output wire mnt_rng_active;
  output wire [LA_W-1:0] mnt_rng_base;
  output wire [LA_W-1:0] mnt_rng_limit;

  `include "fl_regs.vh"

  // requests outstanding per pipe: in the issue register, in flight or waiting for a retry
  localparam integer PIPE_CAP = 4;
  localparam integer OUT_W = 3;
  localparam integer LEFT_W = 4;
  localparam [OUT_W-1:0] PIPE_CAP_OUT = PIPE_CAP[OUT_W-1:0];
  localparam integer ITEM_W = MOP_W + LA_W + SET_W + WAY_W;
  localparam integer I_WAY = 0;
  localparam integer I_SET = I_WAY + WAY_W;
  localparam integer I_ADDR = I_SET + SET_W;
  localparam integer I_OP = I_ADDR + LA_W;

  // phases of an operation
  localparam [1:0] PH_IDLE = 2'd0;
  localparam [1:0] PH_INIT = 2'd1;
  localparam [1:0] PH_WALK = 2'd2;
  localparam [1:0] PH_DRAIN = 2'd3;

  // range arithmetic
  localparam integer SPAN_W = REG_W - OFF_W;
  localparam integer SUM_W = ((LA_W > SPAN_W) ? LA_W : SPAN_W) + 1;
  localparam integer HIGH_W = SUM_W - SPAN_W;
  localparam integer PAGE_LINE_W = PAGE_W - OFF_W;
  localparam integer LA_PAGE_W = LA_W - PAGE_LINE_W;
  localparam integer SCRUB_W = 24;
  localparam integer SET_LAST_INDEX = SETS - 1;
  localparam integer WAY_LAST_INDEX = WAYS - 1;
  localparam [SET_W-1:0] SET_LAST = SET_LAST_INDEX[SET_W-1:0];
  localparam [WAY_W-1:0] WAY_LAST = WAY_LAST_INDEX[WAY_W-1:0];

  integer p;

  // initialization
  reg mnt_init_sent_q;
  reg mnt_init_start_q;
  reg mnt_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_init_sent_q  <= 1'b0;
      mnt_init_start_q <= 1'b0;
      mnt_ready_q      <= 1'b0;
    end else begin
      mnt_init_sent_q  <= 1'b1;
      mnt_init_start_q <= ~mnt_init_sent_q;
      mnt_ready_q      <= mnt_ready_q | (mnt_init_sent_q & ~mnt_init_start_q & (&tag_init_done));
    end
  end

  assign mnt_init_start = mnt_init_start_q;
  assign mnt_ready = mnt_ready_q;

  // command fields
  wire [3:0] mnt_cmd_op = csr_mnt_cmd[FL_MAINT_CMD_OP_SHIFT+:4];
  wire [1:0] mnt_cmd_scope = mnt_cmd_op[3:2];
  wire [1:0] mnt_cmd_act = mnt_cmd_op[1:0];
  wire mnt_cmd_reserved = (mnt_cmd_act == FL_MAINT_ACT_RELEASE) & (mnt_cmd_scope != FL_MAINT_SCOPE_PART);
  wire [41:0] mnt_cmd_base = {
    csr_mnt_arg1[FL_MAINT_ADDR_HI_ADDR_SHIFT+:16], csr_mnt_arg0[REG_W-1:FL_MAINT_ADDR_LO_ADDR_SHIFT]
  };
  wire [LA_W-1:0] mnt_cmd_first = mnt_cmd_base[LA_W-1:0];
  wire [SUM_W-1:0] mnt_cmd_first_ext = {{(SUM_W - LA_W) {1'b0}}, mnt_cmd_first};
  wire [REG_W-1:0] mnt_cmd_size_less = csr_mnt_arg2 - 1'b1;
  wire [SPAN_W-1:0] mnt_cmd_span = mnt_cmd_size_less[REG_W-1:OFF_W];
  wire mnt_cmd_empty = (csr_mnt_arg2 == {REG_W{1'b0}});

  // operation state
  reg [1:0] mnt_phase_q;
  reg [1:0] mnt_scope_q;
  reg [MOP_W-1:0] mnt_mop_q;
  reg [PART_W-1:0] mnt_part_q;
  reg mnt_walk_q;
  reg [LA_W-1:0] mnt_cur_addr_q;
  reg [LA_W-1:0] mnt_last_addr_q;
  reg [LA_W-1:0] mnt_first_addr_q;
  reg [SPAN_W-1:0] mnt_span_q;
  reg [HIGH_W-1:0] mnt_first_high_inc_q;
  reg [SET_W-1:0] mnt_cur_set_q;
  reg [WAY_W-1:0] mnt_cur_way_q;
  reg mnt_range_q;
  reg mnt_range_live_q;
  reg mnt_wb_err_q;
  reg mnt_snap_q;
  reg [LEFT_W-1:0] mnt_left_q;

  wire mnt_start = csr_mnt_start & (mnt_phase_q == PH_IDLE);

  // Range end, from the registered base and span while the operation waits in PH_INIT. Only the
  // span's width is added in that cycle: its carry picks the base's upper part or that part plus
  // one, which is registered at the start, so that the add is not one carry chain over the whole
  // line address. Ranges past the top of the address space stop at the last line.
  wire [SUM_W-1:0] mnt_first_ext = {{(SUM_W - LA_W) {1'b0}}, mnt_first_addr_q};
  wire [SPAN_W:0] mnt_end_low = {1'b0, mnt_first_ext[SPAN_W-1:0]} + {1'b0, mnt_span_q};
  wire [HIGH_W-1:0] mnt_end_high = mnt_end_low[SPAN_W] ? mnt_first_high_inc_q : mnt_first_ext[SUM_W-1:SPAN_W];
  wire [SUM_W-1:0] mnt_end = {mnt_end_high, mnt_end_low[SPAN_W-1:0]};
  wire mnt_end_clip = |mnt_end[SUM_W-1:LA_W];
  wire [LA_W-1:0] mnt_last = mnt_end_clip ? {LA_W{1'b1}} : mnt_end[LA_W-1:0];
  wire mnt_walking = mnt_walk_q & (mnt_phase_q == PH_WALK);

  reg [MOP_W-1:0] mnt_cmd_mop;
  always @(*) begin
    case (mnt_cmd_act)
      FL_MAINT_ACT_CLEAN:
      mnt_cmd_mop = (mnt_cmd_scope == FL_MAINT_SCOPE_RANGE) ? MOP_CLEAN_ADDR : MOP_CLEAN_WAY;
      FL_MAINT_ACT_INV:
      mnt_cmd_mop = (mnt_cmd_scope == FL_MAINT_SCOPE_RANGE) ? MOP_INV_ADDR : MOP_INV_WAY;
      FL_MAINT_ACT_CINV:
      mnt_cmd_mop = (mnt_cmd_scope == FL_MAINT_SCOPE_RANGE) ? MOP_CINV_ADDR : MOP_CINV_WAY;
      default: mnt_cmd_mop = MOP_RELEASE_WAY;
    endcase
  end

  // walk position: a line of the range, or a set and way
  wire [  SET_W-1:0] mnt_cur_hash;
  wire [SLICE_W-1:0] mnt_cur_slice;

  fl_set_hash #(
      .BUILD(BUILD)
  ) u_set_hash (
      .line_addr(mnt_cur_addr_q),
      .set(mnt_cur_hash)
  );

  fl_slice_hash #(
      .BUILD(BUILD)
  ) u_slice_hash (
      .addr ({mnt_cur_addr_q, {OFF_W{1'b0}}}),
      .slice(mnt_cur_slice)
  );

  localparam [SLICE_W-1:0] SLICE_ID = SLICE[SLICE_W-1:0];
  wire mnt_cur_owned = (mnt_cur_slice == SLICE_ID);
  wire [LA_PAGE_W-1:0] mnt_cur_page = mnt_cur_addr_q[LA_W-1:PAGE_LINE_W];
  wire mnt_cur_last_page = (mnt_cur_page == mnt_last_addr_q[LA_W-1:PAGE_LINE_W]);
  wire [LA_W-1:0] mnt_next_page = {mnt_cur_page + 1'b1, {PAGE_LINE_W{1'b0}}};

  wire [SET_W-1:0] mnt_gen_set = mnt_range_q ? mnt_cur_hash : mnt_cur_set_q;
  wire mnt_gen_pipe = mnt_gen_set[0];
  wire mnt_gen_valid = mnt_walking & (~mnt_range_q | mnt_cur_owned);
  wire mnt_gen_skip = mnt_walking & mnt_range_q & ~mnt_cur_owned;
  wire mnt_gen_last = mnt_range_q ? (mnt_cur_addr_q == mnt_last_addr_q) :
      (mnt_scope_q == FL_MAINT_SCOPE_SETWAY) | ((mnt_cur_set_q == SET_LAST) & (mnt_cur_way_q == WAY_LAST));
  wire [ITEM_W-1:0] mnt_gen_item = {
    mnt_mop_q,
    mnt_range_q ? mnt_cur_addr_q : {LA_W{1'b0}},
    mnt_gen_set,
    mnt_range_q ? {WAY_W{1'b0}} : mnt_cur_way_q
  };

  // scrub timer
  reg [SCRUB_W-1:0] mnt_scrub_cnt_q;
  reg mnt_scrub_due_q;
  reg [SET_W-1:0] mnt_scrub_set_q;
  wire [SCRUB_W-1:0] mnt_scrub_interval = csr_scrub_cfg[FL_SCRUB_INTERVAL_SHIFT+:SCRUB_W];
  wire mnt_scrub_off = (mnt_scrub_interval == {SCRUB_W{1'b0}});
  wire mnt_scrub_tick = ~mnt_scrub_off & (mnt_scrub_cnt_q >= mnt_scrub_interval - 1'b1);
  wire [ITEM_W-1:0] mnt_scrub_item = {MOP_SCRUB_SET, {LA_W{1'b0}}, mnt_scrub_set_q, {WAY_W{1'b0}}};

  // per-pipe queues: requests in flight in the pipe, and requests answered with a retry
  wire [PIPES-1:0] mnt_fire;
  wire [PIPES*ITEM_W-1:0] mnt_flight_head;
  wire [PIPES*OUT_W-1:0] mnt_flight_count;
  wire [PIPES*ITEM_W-1:0] mnt_retry_head;
  wire [PIPES*OUT_W-1:0] mnt_retry_count;
  wire [PIPES-1:0] mnt_retry_pop;
  wire [PIPES-1:0] mnt_retry_push = tag_mans_valid & tag_mans_retry;
  wire [PIPES-1:0] mnt_final = tag_mans_valid & ~tag_mans_retry;
  reg [PIPES*OUT_W-1:0] mnt_out_q;
  reg [ITEM_W-1:0] mnt_req_q;
  reg mnt_req_valid_q;

  genvar g;
  generate
    for (g = 0; g < PIPES; g = g + 1) begin : g_pipe
      fl_dat_fifo #(
          .WIDTH(ITEM_W),
          .DEPTH(PIPE_CAP),
          .CNT_W(OUT_W)
      ) u_flight (
          .clk(clk),
          .rst_n(rst_n),
          .push(mnt_fire[g]),
          .push_data(mnt_req_q),
          .pop(tag_mans_valid[g]),
          .head(mnt_flight_head[g*ITEM_W+:ITEM_W]),
          .count(mnt_flight_count[g*OUT_W+:OUT_W])
      );

      fl_dat_fifo #(
          .WIDTH(ITEM_W),
          .DEPTH(PIPE_CAP),
          .CNT_W(OUT_W)
      ) u_retry (
          .clk(clk),
          .rst_n(rst_n),
          .push(mnt_retry_push[g]),
          .push_data(mnt_flight_head[g*ITEM_W+:ITEM_W]),
          .pop(mnt_retry_pop[g]),
          .head(mnt_retry_head[g*ITEM_W+:ITEM_W]),
          .count(mnt_retry_count[g*OUT_W+:OUT_W])
      );

      assign mnt_fire[g] = mnt_req_valid_q & (mnt_req_q[I_SET] == g) & tag_mreq_ready[g];
    end
  endgenerate

  // issue register: retries first, then scrub and walk steps in turn
  reg mnt_retry_turn_q;
  reg mnt_walk_turn_q;
  wire mnt_load = ~mnt_req_valid_q | (|mnt_fire);
  wire [PIPES-1:0] mnt_retry_ready;
  assign mnt_retry_ready[0] = (mnt_retry_count[0+:OUT_W] != {OUT_W{1'b0}});
  assign mnt_retry_ready[1] = (mnt_retry_count[OUT_W+:OUT_W] != {OUT_W{1'b0}});
  wire mnt_retry_pick = mnt_retry_ready[1] & (~mnt_retry_ready[0] | mnt_retry_turn_q);
  wire mnt_room_scrub = (mnt_out_q[mnt_scrub_set_q[0]*OUT_W+:OUT_W] < PIPE_CAP_OUT);
  wire mnt_room_gen = (mnt_out_q[mnt_gen_pipe*OUT_W+:OUT_W] < PIPE_CAP_OUT);
  wire mnt_take_retry = mnt_load & (|mnt_retry_ready);
  wire mnt_scrub_can = mnt_scrub_due_q & mnt_ready_q & mnt_room_scrub;
  wire mnt_gen_can = mnt_gen_valid & mnt_room_gen & (mnt_left_q != {LEFT_W{1'b1}});
  wire mnt_take_scrub = mnt_load & ~(|mnt_retry_ready) & mnt_scrub_can & ~(mnt_gen_can & mnt_walk_turn_q);
  wire mnt_take_gen = mnt_load & ~(|mnt_retry_ready) & mnt_gen_can & ~(mnt_scrub_can & ~mnt_walk_turn_q);
  assign mnt_retry_pop[0] = mnt_take_retry & ~mnt_retry_pick;
  assign mnt_retry_pop[1] = mnt_take_retry & mnt_retry_pick;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_req_valid_q  <= 1'b0;
      mnt_req_q        <= {ITEM_W{1'b0}};
      mnt_retry_turn_q <= 1'b0;
      mnt_walk_turn_q  <= 1'b0;
    end else begin
      if (mnt_take_scrub) begin
        mnt_walk_turn_q <= 1'b1;
      end else if (mnt_take_gen) begin
        mnt_walk_turn_q <= 1'b0;
      end
      if (mnt_take_retry) begin
        mnt_req_valid_q  <= 1'b1;
        mnt_req_q        <= mnt_retry_head[mnt_retry_pick*ITEM_W+:ITEM_W];
        mnt_retry_turn_q <= ~mnt_retry_pick;
      end else if (mnt_take_scrub) begin
        mnt_req_valid_q <= 1'b1;
        mnt_req_q       <= mnt_scrub_item;
      end else if (mnt_take_gen) begin
        mnt_req_valid_q <= 1'b1;
        mnt_req_q       <= mnt_gen_item;
      end else if (|mnt_fire) begin
        mnt_req_valid_q <= 1'b0;
      end
    end
  end

  // outstanding requests per pipe, and walk requests not yet performed
  wire mnt_new_pipe = mnt_take_scrub ? mnt_scrub_set_q[0] : mnt_gen_pipe;
  wire mnt_new = mnt_take_scrub | mnt_take_gen;
  reg [1:0] mnt_done_steps;
  always @(*) begin
    mnt_done_steps = 2'd0;
    for (p = 0; p < PIPES; p = p + 1) begin
      if (mnt_final[p] && (mnt_flight_head[p*ITEM_W+I_OP+:MOP_W] != MOP_SCRUB_SET)) begin
        mnt_done_steps = mnt_done_steps + 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_out_q  <= {(PIPES * OUT_W) {1'b0}};
      mnt_left_q <= {LEFT_W{1'b0}};
    end else begin
      for (p = 0; p < PIPES; p = p + 1) begin
        mnt_out_q[p*OUT_W+:OUT_W] <= mnt_out_q[p*OUT_W+:OUT_W] +
            {{(OUT_W - 1) {1'b0}}, mnt_new & (mnt_new_pipe == p[0])} -
            {{(OUT_W - 1) {1'b0}}, mnt_final[p]};
      end
      mnt_left_q <= mnt_left_q + {{(LEFT_W - 1) {1'b0}}, mnt_take_gen} - {{(LEFT_W - 2) {1'b0}}, mnt_done_steps};
    end
  end

  // scrub steps
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_scrub_cnt_q <= {SCRUB_W{1'b0}};
      mnt_scrub_due_q <= 1'b0;
      mnt_scrub_set_q <= {SET_W{1'b0}};
    end else begin
      if (mnt_scrub_off || mnt_scrub_tick) begin
        mnt_scrub_cnt_q <= {SCRUB_W{1'b0}};
      end else begin
        mnt_scrub_cnt_q <= mnt_scrub_cnt_q + 1'b1;
      end
      if (mnt_scrub_off) begin
        mnt_scrub_due_q <= 1'b0;
      end else if (mnt_scrub_tick) begin
        mnt_scrub_due_q <= 1'b1;
      end else if (mnt_take_scrub) begin
        mnt_scrub_due_q <= 1'b0;
      end
      if (mnt_take_scrub) begin
        mnt_scrub_set_q <= mnt_scrub_set_q + 1'b1;
      end
    end
  end

  // operation: wait for initialization, walk, then drain the write-backs flagged at the walk end;
  // the flags are set at the end of the snapshot cycle, so that cycle cannot finish the drain
  wire mnt_walk_end = (mnt_phase_q == PH_WALK) & ~mnt_walk_q & (mnt_left_q == {LEFT_W{1'b0}});
  wire mnt_drained = ~mnt_snap_q & ~wbb_snap_busy & ~mem_snap_busy;

  reg [1:0] mnt_phase_next;

  always @(*) begin
    mnt_phase_next = mnt_phase_q;
    if (mnt_start) begin
      mnt_phase_next = PH_INIT;
    end else begin
      case (mnt_phase_q)
        PH_INIT: if (mnt_ready_q) mnt_phase_next = PH_WALK;
        PH_WALK: if (mnt_walk_end) mnt_phase_next = PH_DRAIN;
        PH_DRAIN: if (mnt_drained) mnt_phase_next = PH_IDLE;
        default: mnt_phase_next = mnt_phase_q;
      endcase
    end
  end

  wire [MOP_W-1:0] mnt_mop_next = mnt_start ? mnt_cmd_mop : mnt_mop_q;
  wire mnt_range_live_next = mnt_start ? (mnt_cmd_scope == FL_MAINT_SCOPE_RANGE) & ~mnt_cmd_reserved & ~mnt_cmd_empty :
      mnt_range_live_q;

  // Status outputs, each a flop loaded from the next phase. The range seen by the prefetcher rises
  // with the walk as before, and ends a cycle after top_maint_done, which it takes registered.
  // Busy and done have a flop for fl_top and another for fl_csr, so that neither long wire carries
  // the other's load. Each holds the complement, because the flops of the library have an inverted
  // output only, so the outputs leave their flops with no inverter behind them.
  reg mnt_busy_n_q;
  reg mnt_done_n_q;
  reg mnt_csr_busy_n_q;
  reg mnt_csr_done_n_q;
  reg mnt_drain_q;
  reg mnt_hold_q;
  reg mnt_rng_active_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_busy_n_q     <= 1'b1;
      mnt_done_n_q     <= 1'b0;
      mnt_csr_busy_n_q <= 1'b1;
      mnt_csr_done_n_q <= 1'b0;
      mnt_drain_q      <= 1'b0;
      mnt_hold_q       <= 1'b0;
      mnt_rng_active_q <= 1'b0;
    end else begin
      mnt_busy_n_q     <= (mnt_phase_next == PH_IDLE);
      mnt_done_n_q     <= (mnt_phase_next != PH_IDLE);
      mnt_csr_busy_n_q <= (mnt_phase_next == PH_IDLE);
      mnt_csr_done_n_q <= (mnt_phase_next != PH_IDLE);
      mnt_drain_q      <= (mnt_phase_next == PH_DRAIN);
      mnt_hold_q       <= (mnt_phase_next != PH_IDLE) & ((mnt_mop_next == MOP_CLEAN_WAY) | (mnt_mop_next == MOP_CINV_WAY));
      mnt_rng_active_q <= mnt_range_live_next & ((mnt_phase_next == PH_WALK) | (mnt_phase_next == PH_DRAIN) |
                                                 ((mnt_phase_next == PH_IDLE) & ~top_maint_done));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mnt_phase_q          <= PH_IDLE;
      mnt_scope_q          <= FL_MAINT_SCOPE_RANGE;
      mnt_mop_q            <= MOP_CLEAN_ADDR;
      mnt_part_q           <= {PART_W{1'b0}};
      mnt_walk_q           <= 1'b0;
      mnt_range_q          <= 1'b0;
      mnt_range_live_q     <= 1'b0;
      mnt_cur_addr_q       <= {LA_W{1'b0}};
      mnt_first_addr_q     <= {LA_W{1'b0}};
      mnt_last_addr_q      <= {LA_W{1'b0}};
      mnt_span_q           <= {SPAN_W{1'b0}};
      mnt_first_high_inc_q <= {HIGH_W{1'b0}};
      mnt_cur_set_q        <= {SET_W{1'b0}};
      mnt_cur_way_q        <= {WAY_W{1'b0}};
      mnt_wb_err_q         <= 1'b0;
      mnt_snap_q           <= 1'b0;
    end else begin
      mnt_snap_q <= mnt_walk_end;
      mnt_phase_q <= mnt_phase_next;
      if (mnt_start) begin
        mnt_scope_q <= mnt_cmd_scope;
        mnt_mop_q <= mnt_cmd_mop;
        mnt_part_q <= csr_mnt_cmd[FL_MAINT_CMD_PART_SHIFT+:PART_W];
        mnt_range_q <= (mnt_cmd_scope == FL_MAINT_SCOPE_RANGE);
        mnt_range_live_q <= (mnt_cmd_scope == FL_MAINT_SCOPE_RANGE) & ~mnt_cmd_reserved & ~mnt_cmd_empty;
        mnt_walk_q       <= ~mnt_cmd_reserved & ~((mnt_cmd_scope == FL_MAINT_SCOPE_RANGE) & mnt_cmd_empty);
        mnt_cur_addr_q <= mnt_cmd_first;
        mnt_first_addr_q <= mnt_cmd_first;
        mnt_span_q <= mnt_cmd_span;
        mnt_first_high_inc_q <= mnt_cmd_first_ext[SUM_W-1:SPAN_W] + 1'b1;
        mnt_wb_err_q <= 1'b0;
        if (mnt_cmd_scope == FL_MAINT_SCOPE_SETWAY) begin
          mnt_cur_set_q <= csr_mnt_cmd[FL_MAINT_CMD_SET_SHIFT+:SET_W];
          mnt_cur_way_q <= csr_mnt_cmd[FL_MAINT_CMD_WAY_SHIFT+:WAY_W];
        end else begin
          mnt_cur_set_q <= {SET_W{1'b0}};
          mnt_cur_way_q <= {WAY_W{1'b0}};
        end
      end else begin
        if ((mnt_phase_q != PH_IDLE) && mem_err_valid) begin
          mnt_wb_err_q <= 1'b1;
        end

        if (mnt_phase_q == PH_INIT) mnt_last_addr_q <= mnt_last;

        // walk steps
        if (mnt_take_gen) begin
          if (mnt_gen_last) begin
            mnt_walk_q <= 1'b0;
          end else if (mnt_range_q) begin
            mnt_cur_addr_q <= mnt_cur_addr_q + 1'b1;
          end else if (mnt_cur_set_q == SET_LAST) begin
            mnt_cur_set_q <= {SET_W{1'b0}};
            mnt_cur_way_q <= mnt_cur_way_q + 1'b1;
          end else begin
            mnt_cur_set_q <= mnt_cur_set_q + 1'b1;
          end
        end else if (mnt_gen_skip) begin
          if (mnt_cur_last_page) begin
            mnt_walk_q <= 1'b0;
          end else begin
            mnt_cur_addr_q <= mnt_next_page;
          end
        end
      end
    end
  end

  // outputs
  assign mnt_busy = ~mnt_busy_n_q;
  assign mnt_done = ~mnt_done_n_q;
  assign mnt_csr_busy = ~mnt_csr_busy_n_q;
  assign mnt_csr_done = ~mnt_csr_done_n_q;
  assign mnt_wb_err = mnt_wb_err_q;
  assign mnt_drain = mnt_drain_q;
  assign mnt_snap = mnt_snap_q;

  // a clean by set and way, partition or whole cache finds buffered lines by no lookup, so the
  // buffer keeps every entry from being taken back until the operation is done
  assign mnt_hold = mnt_hold_q;

  assign mnt_req_valid[0] = mnt_req_valid_q & ~mnt_req_q[I_SET];
  assign mnt_req_valid[1] = mnt_req_valid_q & mnt_req_q[I_SET];
  assign mnt_req_op = mnt_req_q[I_OP+:MOP_W];
  assign mnt_req_addr = mnt_req_q[I_ADDR+:LA_W];
  assign mnt_req_set = mnt_req_q[I_SET+:SET_W];
  assign mnt_req_way = mnt_req_q[I_WAY+:WAY_W];
  assign mnt_req_part = mnt_part_q;
  assign mnt_req_part_only = (mnt_scope_q == FL_MAINT_SCOPE_PART);

  // The range seen by the prefetcher, last line included. It is held after this slice has
  // finished until every slice has, because MAINT_STATUS.DONE is the AND over the slices.
  assign mnt_rng_active = mnt_rng_active_q;
  assign mnt_rng_base = mnt_first_addr_q;
  assign mnt_rng_limit = mnt_last_addr_q;

  // reserved and out-of-build command bits; the in-flight counts are for the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire mnt_unused = &{
    1'b0,
    csr_mnt_cmd,
    csr_mnt_arg0[OFF_W-1:0],
    csr_mnt_arg1,
    csr_scrub_cfg,
    mnt_cmd_base,
    mnt_cmd_first_ext[SPAN_W-1:0],
    mnt_cmd_size_less[OFF_W-1:0],
    mnt_flight_count
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
