module fl_tag_s1 (
    clk,
    rst_n,
    axs_rd_valid,
    axs_rd_addr,
    axs_rd_part,
    axs_rd_rob,
    axs_wr_valid,
    axs_wr_addr,
    axs_wr_part,
    axs_wr_wdb,
    axs_wr_full,
    msh_fupd_valid,
    msh_fupd_set,
    msh_fupd_way,
    msh_fupd_addr,
    mnt_req_valid,
    mnt_req_op,
    mnt_req_addr,
    mnt_req_set,
    mnt_req_way,
    mnt_req_part,
    mnt_req_part_only,
    pfe_prb_valid,
    pfe_prb_addr,
    pfe_prb_part,
    tag_init_busy_q,
    tag_init_done_q,
    tag_skid_valid_q,
    tag_skid_req_q,
    tag_valid_s2,
    tag_req_s2,
    tag_valid_s3,
    tag_req_s3,
    tag_valid_s4,
    tag_req_s4,
    tag_park_valid_q,
    tag_park_req_q,
    tag_valid_s5,
    tag_req_s5,
    tag_twb_entry_valid,
    tag_twb_entry_set,
    tag_twb_force,
    tag_drd_wait_valid,
    tag_drd_wait_set,
    tag_rd_ready,
    tag_wr_ready,
    tag_fupd_ready,
    tag_mreq_ready,
    tag_prb_ready,
    tag_fupd_wait,
    tag_rd_stored_valid,
    tag_rd_stored_part,
    tag_grant_s1,
    tag_req_s1
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"
  `include "fl_tag_req.vh"

  localparam integer DRD_WAITS = 2 * DRD_SLOTS;

  input wire clk;
  input wire rst_n;

  // sources
  input wire axs_rd_valid;
  input wire [LA_W-1:0] axs_rd_addr;
  input wire [PART_W-1:0] axs_rd_part;
  input wire [ROB_W-1:0] axs_rd_rob;
  input wire axs_wr_valid;
  input wire [LA_W-1:0] axs_wr_addr;
  input wire [PART_W-1:0] axs_wr_part;
  input wire [WDB_W-1:0] axs_wr_wdb;
  input wire axs_wr_full;
  input wire msh_fupd_valid;
  input wire [SET_W-1:0] msh_fupd_set;
  input wire [WAY_W-1:0] msh_fupd_way;
  input wire [LA_W-1:0] msh_fupd_addr;
  input wire mnt_req_valid;
  input wire [MOP_W-1:0] mnt_req_op;
  input wire [LA_W-1:0] mnt_req_addr;
  input wire [SET_W-1:0] mnt_req_set;
  input wire [WAY_W-1:0] mnt_req_way;
  input wire [PART_W-1:0] mnt_req_part;
  input wire mnt_req_part_only;
  input wire pfe_prb_valid;
  input wire [LA_W-1:0] pfe_prb_addr;
  input wire [PART_W-1:0] pfe_prb_part;

  // pipe state
  input wire tag_init_busy_q;
  input wire tag_init_done_q;
  input wire tag_skid_valid_q;
  // the blocking test reads the set field of each record
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [REQ_W-1:0] tag_skid_req_q;
  input wire tag_valid_s2;
  input wire [REQ_W-1:0] tag_req_s2;
  input wire tag_valid_s3;
  input wire [REQ_W-1:0] tag_req_s3;
  input wire tag_valid_s4;
  input wire [REQ_W-1:0] tag_req_s4;
  input wire tag_park_valid_q;
  input wire [REQ_W-1:0] tag_park_req_q;
  input wire tag_valid_s5;
  input wire [REQ_W-1:0] tag_req_s5;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [1:0] tag_twb_entry_valid;
  input wire [2*SET_W-1:0] tag_twb_entry_set;
  input wire [1:0] tag_twb_force;

  // sets of the stage-4 reads still queued in the data banks, DRD_SLOTS per bank select
  input wire [DRD_WAITS-1:0] tag_drd_wait_valid;
  input wire [DRD_WAITS*SET_W-1:0] tag_drd_wait_set;

  // readies, from the buffer counts
  output wire tag_rd_ready;
  output wire tag_wr_ready;
  output wire tag_fupd_ready;
  output wire tag_mreq_ready;
  output wire tag_prb_ready;

  // a fill-side update is offered or buffered
  output wire tag_fupd_wait;

  // reads stored in the read buffer
  output wire [1:0] tag_rd_stored_valid;
  output wire [2*PART_W-1:0] tag_rd_stored_part;

  // grant and granted request
  output wire [SRCS-1:0] tag_grant_s1;
  output reg [REQ_W-1:0] tag_req_s1;

  genvar k;
  genvar d;

  // set of every offer

  wire [SET_W-1:0] tag_rd_set_in;
  wire [SET_W-1:0] tag_wr_set_in;
  wire [SET_W-1:0] tag_prb_set_in;
  wire [SET_W-1:0] tag_mnt_hash_in;
  wire [SET_W-1:0] tag_mnt_set_in;
  wire tag_mnt_by_addr_in;

  fl_set_hash #(
      .BUILD(BUILD)
  ) u_rd_hash (
      .line_addr(axs_rd_addr),
      .set(tag_rd_set_in)
  );

  fl_set_hash #(
      .BUILD(BUILD)
  ) u_wr_hash (
      .line_addr(axs_wr_addr),
      .set(tag_wr_set_in)
  );

  fl_set_hash #(
      .BUILD(BUILD)
  ) u_prb_hash (
      .line_addr(pfe_prb_addr),
      .set(tag_prb_set_in)
  );

  fl_set_hash #(
      .BUILD(BUILD)
  ) u_mnt_hash (
      .line_addr(mnt_req_addr),
      .set(tag_mnt_hash_in)
  );

  assign tag_mnt_by_addr_in = (mnt_req_op == MOP_CLEAN_ADDR) | (mnt_req_op == MOP_INV_ADDR) |
      (mnt_req_op == MOP_CINV_ADDR);
  assign tag_mnt_set_in = tag_mnt_by_addr_in ? tag_mnt_hash_in : mnt_req_set;

  // receive buffers

  // Every source is taken into a two-entry buffer whose ready comes from its count, and the
  // arbiter grants from the buffer heads. An empty buffer passes its offer through, so a read
  // offered to an idle pipe is granted in the cycle of the offer.
  localparam integer RD_BUF_W = ROB_W + PART_W + LA_W + SET_W;
  localparam integer WR_BUF_W = 1 + WDB_W + PART_W + LA_W + SET_W;
  localparam integer FUPD_BUF_W = LA_W + WAY_W + SET_W;
  localparam integer MNT_BUF_W = 1 + PART_W + WAY_W + SET_W + LA_W + MOP_W;
  localparam integer PRB_BUF_W = PART_W + LA_W + SET_W;

  wire [SRCS-1:0] tag_src_valid_s1;
  reg [RD_BUF_W-1:0] tag_rd_buf;
  wire [WR_BUF_W-1:0] tag_wr_buf;
  wire [FUPD_BUF_W-1:0] tag_fupd_buf;
  wire [MNT_BUF_W-1:0] tag_mnt_buf;
  wire [PRB_BUF_W-1:0] tag_prb_buf;

  fl_rx_buf #(
      .WIDTH(WR_BUF_W)
  ) u_wr_buf (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(axs_wr_valid),
      .in_ready(tag_wr_ready),
      .in_data({axs_wr_full, axs_wr_wdb, axs_wr_part, axs_wr_addr, tag_wr_set_in}),
      .out_valid(tag_src_valid_s1[SRC_WR]),
      .out_ready(tag_grant_s1[SRC_WR]),
      .out_data(tag_wr_buf)
  );

  fl_rx_buf #(
      .WIDTH(FUPD_BUF_W)
  ) u_fupd_buf (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(msh_fupd_valid),
      .in_ready(tag_fupd_ready),
      .in_data({msh_fupd_addr, msh_fupd_way, msh_fupd_set}),
      .out_valid(tag_src_valid_s1[SRC_FUPD]),
      .out_ready(tag_grant_s1[SRC_FUPD]),
      .out_data(tag_fupd_buf)
  );

  fl_rx_buf #(
      .WIDTH(MNT_BUF_W)
  ) u_mnt_buf (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(mnt_req_valid),
      .in_ready(tag_mreq_ready),
      .in_data({
        mnt_req_part_only, mnt_req_part, mnt_req_way, tag_mnt_set_in, mnt_req_addr, mnt_req_op
      }),
      .out_valid(tag_src_valid_s1[SRC_MNT]),
      .out_ready(tag_grant_s1[SRC_MNT]),
      .out_data(tag_mnt_buf)
  );

  fl_rx_buf #(
      .WIDTH(PRB_BUF_W)
  ) u_prb_buf (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(pfe_prb_valid),
      .in_ready(tag_prb_ready),
      .in_data({pfe_prb_part, pfe_prb_addr, tag_prb_set_in}),
      .out_valid(tag_src_valid_s1[SRC_PRB]),
      .out_ready(tag_grant_s1[SRC_PRB]),
      .out_data(tag_prb_buf)
  );

  // read buffer

  // Both read slots and the offer are candidates for the grant. A read never passes an older read
  // of its own partition, and a partition other than the one of the last read grant goes first,
  // so that one partition's stream does not queue another partition's reads in front of the pipe.
  // The ready comes from the slot count alone, as for the other sources.
  localparam integer RD_CANDS = 3;
  localparam integer RD_OFFER = 2;

  reg [1:0] tag_rd_slot_valid_q;
  reg [RD_BUF_W-1:0] tag_rd_slot_q[0:1];
  reg tag_rd_older_q;
  reg [PART_W-1:0] tag_rd_last_part_q;

  assign tag_rd_ready = ~&tag_rd_slot_valid_q;
  assign tag_rd_stored_valid = tag_rd_slot_valid_q;
  wire tag_rd_take = axs_rd_valid & tag_rd_ready;

  wire [RD_CANDS-1:0] tag_rd_cand_valid = {tag_rd_take, tag_rd_slot_valid_q};
  wire [RD_CANDS*RD_BUF_W-1:0] tag_rd_cand = {
    axs_rd_rob, axs_rd_part, axs_rd_addr, tag_rd_set_in, tag_rd_slot_q[1], tag_rd_slot_q[0]
  };
  wire [RD_CANDS*PART_W-1:0] tag_rd_cand_part;
  wire [RD_CANDS*SET_W-1:0] tag_rd_cand_set;

  generate
    for (k = 0; k < RD_CANDS; k = k + 1) begin : g_rd_cand
      assign tag_rd_cand_part[k*PART_W+:PART_W] = tag_rd_cand[k*RD_BUF_W+SET_W+LA_W+:PART_W];
      assign tag_rd_cand_set[k*SET_W+:SET_W] = tag_rd_cand[k*RD_BUF_W+:SET_W];
    end
  endgenerate

  assign tag_rd_stored_part = tag_rd_cand_part[0+:2*PART_W];

  // oldest read of each partition, the offer being younger than both slots
  wire tag_rd_same_slots = tag_rd_cand_part[0+:PART_W] == tag_rd_cand_part[PART_W+:PART_W];
  wire tag_rd_same_offer0 = tag_rd_cand_part[0+:PART_W] == tag_rd_cand_part[2*PART_W+:PART_W];
  wire tag_rd_same_offer1 = tag_rd_cand_part[PART_W+:PART_W] == tag_rd_cand_part[2*PART_W+:PART_W];
  wire [RD_CANDS-1:0] tag_rd_oldest;

  assign tag_rd_oldest[0] = tag_rd_slot_valid_q[0] &
      ~(tag_rd_slot_valid_q[1] & tag_rd_older_q & tag_rd_same_slots);
  assign tag_rd_oldest[1] = tag_rd_slot_valid_q[1] &
      ~(tag_rd_slot_valid_q[0] & ~tag_rd_older_q & tag_rd_same_slots);
  assign tag_rd_oldest[RD_OFFER] = tag_rd_take & ~(tag_rd_slot_valid_q[0] & tag_rd_same_offer0) &
      ~(tag_rd_slot_valid_q[1] & tag_rd_same_offer1);

  // buffer heads
  wire [SET_W-1:0] tag_rd_set_s1 = tag_rd_buf[0+:SET_W];
  wire [LA_W-1:0] tag_rd_addr_s1 = tag_rd_buf[SET_W+:LA_W];
  wire [PART_W-1:0] tag_rd_part_s1 = tag_rd_buf[SET_W+LA_W+:PART_W];
  wire [ROB_W-1:0] tag_rd_rob_s1 = tag_rd_buf[SET_W+LA_W+PART_W+:ROB_W];

  wire [SET_W-1:0] tag_wr_set_s1 = tag_wr_buf[0+:SET_W];
  wire [LA_W-1:0] tag_wr_addr_s1 = tag_wr_buf[SET_W+:LA_W];
  wire [PART_W-1:0] tag_wr_part_s1 = tag_wr_buf[SET_W+LA_W+:PART_W];
  wire [WDB_W-1:0] tag_wr_wdb_s1 = tag_wr_buf[SET_W+LA_W+PART_W+:WDB_W];
  wire tag_wr_full_s1 = tag_wr_buf[WR_BUF_W-1];

  wire [SET_W-1:0] tag_fupd_set_s1 = tag_fupd_buf[0+:SET_W];
  wire [WAY_W-1:0] tag_fupd_way_s1 = tag_fupd_buf[SET_W+:WAY_W];
  wire [LA_W-1:0] tag_fupd_addr_s1 = tag_fupd_buf[SET_W+WAY_W+:LA_W];

  wire [MOP_W-1:0] tag_mnt_op_s1 = tag_mnt_buf[0+:MOP_W];
  wire [LA_W-1:0] tag_mnt_addr_s1 = tag_mnt_buf[MOP_W+:LA_W];
  wire [SET_W-1:0] tag_mnt_set_s1 = tag_mnt_buf[MOP_W+LA_W+:SET_W];
  wire [WAY_W-1:0] tag_mnt_way_s1 = tag_mnt_buf[MOP_W+LA_W+SET_W+:WAY_W];
  wire [PART_W-1:0] tag_mnt_part_s1 = tag_mnt_buf[MOP_W+LA_W+SET_W+WAY_W+:PART_W];
  wire tag_mnt_only_s1 = tag_mnt_buf[MNT_BUF_W-1];

  wire [SET_W-1:0] tag_prb_set_s1 = tag_prb_buf[0+:SET_W];
  wire [LA_W-1:0] tag_prb_addr_s1 = tag_prb_buf[SET_W+:LA_W];
  wire [PART_W-1:0] tag_prb_part_s1 = tag_prb_buf[SET_W+LA_W+:PART_W];

  // data scrub way, one per scrub step, moved on after the last set of this pipe
  reg [WAY_W-1:0] tag_scrub_way_q;
  wire tag_mnt_scrub_s1 = (tag_mnt_op_s1 == MOP_SCRUB_SET);

  // Once fl_msh hands a fill-side update over it frees the MSHR, so a request that passed a
  // buffered update could miss in both and allocate the line again. A stored update therefore
  // blocks the other sources until it is granted. Updates come only from failed fills. The
  // count follows that of u_fupd_buf.
  reg [1:0] tag_fupd_count_q;
  wire tag_fupd_push = msh_fupd_valid & tag_fupd_ready &
      ~((tag_fupd_count_q == 2'd0) & tag_grant_s1[SRC_FUPD]);
  wire tag_fupd_pop = tag_grant_s1[SRC_FUPD] & (tag_fupd_count_q != 2'd0);
  wire tag_fupd_held = (tag_fupd_count_q != 2'd0);

  // stage 5 gives way only to an update held here, which needs its set free to be granted
  assign tag_fupd_wait = tag_fupd_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_fupd_count_q <= 2'd0;
    end else if (tag_fupd_push & ~tag_fupd_pop) begin
      tag_fupd_count_q <= tag_fupd_count_q + 2'd1;
    end else if (~tag_fupd_push & tag_fupd_pop) begin
      tag_fupd_count_q <= tag_fupd_count_q - 2'd1;
    end
  end

  // blocking

  // one lane per read candidate and per head of the other sources
  localparam integer LANES = RD_CANDS + SRCS - 1;

  wire [LANES*SET_W-1:0] tag_lane_set_s1 = {
    tag_prb_set_s1, tag_mnt_set_s1, tag_fupd_set_s1, tag_wr_set_s1, tag_rd_cand_set
  };
  wire [LANES-1:0] tag_lane_pipe_s1;
  wire [LANES-1:0] tag_lane_twb_s1;
  wire [LANES-1:0] tag_lane_drd_s1;

  generate
    for (k = 0; k < LANES; k = k + 1) begin : g_block
      wire [SET_W-1:0] tag_set = tag_lane_set_s1[k*SET_W+:SET_W];
      assign tag_lane_pipe_s1[k] =
          (tag_skid_valid_q & (tag_skid_req_q[R_SET+:SET_W] == tag_set)) |
          (tag_valid_s2 & (tag_req_s2[R_SET+:SET_W] == tag_set)) |
          (tag_valid_s3 & (tag_req_s3[R_SET+:SET_W] == tag_set)) |
          (tag_valid_s4 & (tag_req_s4[R_SET+:SET_W] == tag_set)) |
          (tag_park_valid_q & (tag_park_req_q[R_SET+:SET_W] == tag_set)) |
          (tag_valid_s5 & (tag_req_s5[R_SET+:SET_W] == tag_set));
      assign tag_lane_twb_s1[k] =
          (tag_twb_entry_valid[0] & (tag_twb_entry_set[0+:SET_W] == tag_set)) |
          (tag_twb_entry_valid[1] & (tag_twb_entry_set[SET_W+:SET_W] == tag_set));

      // a queued bank read must not be overtaken by a later commit to its row
      wire [DRD_WAITS-1:0] tag_drd_hit;
      for (d = 0; d < DRD_WAITS; d = d + 1) begin : g_drd
        assign tag_drd_hit[d] = tag_drd_wait_valid[d] & (tag_drd_wait_set[d*SET_W+:SET_W] == tag_set);
      end
      assign tag_lane_drd_s1[k] = |tag_drd_hit;
    end
  endgenerate

  // arbitration

  // A buffered tag write that holds up a request, or has waited too long, needs a cycle in which
  // stage 2 does not read its tag bank. Only requests for that bank are held back, because a
  // request for the other bank leaves the write its cycle as an idle stage 2 would. A probe held
  // up by the write does not ask for the bubble, so that a probe never holds back demand requests,
  // and the write still drains by its age.
  localparam integer HOLD_LANES = LANES - 1;

  wire [HOLD_LANES-1:0] tag_lane_valid_s1 = {tag_src_valid_s1[SRC_MNT:SRC_WR], tag_rd_oldest};

  wire [1:0] tag_twb_want;
  wire [1:0] tag_bubble_bank;
  wire [LANES-1:0] tag_lane_bubble_s1;

  generate
    for (k = 0; k < 2; k = k + 1) begin : g_twb_want
      wire [HOLD_LANES-1:0] tag_held;
      for (d = 0; d < HOLD_LANES; d = d + 1) begin : g_lane
        assign tag_held[d] = tag_lane_valid_s1[d] &
            (tag_lane_set_s1[d*SET_W+:SET_W] == tag_twb_entry_set[k*SET_W+:SET_W]);
      end
      assign tag_twb_want[k] = tag_twb_entry_valid[k] & (tag_twb_force[k] | (|tag_held));
    end
  endgenerate

  assign tag_bubble_bank[0] = (tag_twb_want[0] & ~tag_twb_entry_set[1]) |
      (tag_twb_want[1] & ~tag_twb_entry_set[SET_W+1]);
  assign tag_bubble_bank[1] = (tag_twb_want[0] & tag_twb_entry_set[1]) |
      (tag_twb_want[1] & tag_twb_entry_set[SET_W+1]);

  generate
    for (k = 0; k < LANES; k = k + 1) begin : g_bubble
      assign tag_lane_bubble_s1[k] = tag_bubble_bank[tag_lane_set_s1[k*SET_W+1]];
    end
  endgenerate

  wire [LANES-1:0] tag_lane_blocked_s1 = tag_lane_pipe_s1 | tag_lane_twb_s1 | tag_lane_drd_s1 |
      tag_lane_bubble_s1;

  // read pick
  wire [RD_CANDS-1:0] tag_rd_go = tag_rd_oldest & ~tag_lane_blocked_s1[RD_CANDS-1:0];
  wire [RD_CANDS-1:0] tag_rd_turn;
  reg [RD_CANDS-1:0] tag_rd_pick;

  generate
    for (k = 0; k < RD_CANDS; k = k + 1) begin : g_rd_turn
      assign tag_rd_turn[k] = tag_rd_go[k] & (tag_rd_cand_part[k*PART_W+:PART_W] != tag_rd_last_part_q);
    end
  endgenerate

  wire [RD_CANDS-1:0] tag_rd_want = (|tag_rd_turn) ? tag_rd_turn : tag_rd_go;

  always @(*) begin
    tag_rd_pick = {RD_CANDS{1'b0}};
    if (tag_rd_want[0] && (!tag_rd_want[1] || !tag_rd_older_q)) begin
      tag_rd_pick[0] = 1'b1;
    end else if (tag_rd_want[1]) begin
      tag_rd_pick[1] = 1'b1;
    end else if (tag_rd_want[RD_OFFER]) begin
      tag_rd_pick[RD_OFFER] = 1'b1;
    end
  end

  integer c;
  always @(*) begin
    tag_rd_buf = {RD_BUF_W{1'b0}};
    for (c = 0; c < RD_CANDS; c = c + 1) begin
      if (tag_rd_pick[c]) tag_rd_buf = tag_rd_buf | tag_rd_cand[c*RD_BUF_W+:RD_BUF_W];
    end
  end

  assign tag_src_valid_s1[SRC_RD] = |tag_rd_cand_valid;

  // read slots
  wire tag_rd_grant = tag_grant_s1[SRC_RD];
  wire tag_rd_push = tag_rd_take & ~(tag_rd_grant & tag_rd_pick[RD_OFFER]);
  wire tag_rd_push_slot = tag_rd_slot_valid_q[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_rd_slot_valid_q <= 2'b00;
      tag_rd_older_q <= 1'b0;
      tag_rd_last_part_q <= {PART_W{1'b0}};
    end else begin
      tag_rd_slot_valid_q <= (tag_rd_slot_valid_q & ~({2{tag_rd_grant}} & tag_rd_pick[1:0])) |
          ({2{tag_rd_push}} & {tag_rd_push_slot, ~tag_rd_push_slot});
      if (tag_rd_push) tag_rd_older_q <= ~tag_rd_push_slot;
      if (tag_rd_grant) tag_rd_last_part_q <= tag_rd_buf[SET_W+LA_W+:PART_W];
    end
  end

  always @(posedge clk) begin
    if (tag_rd_push && !tag_rd_push_slot)
      tag_rd_slot_q[0] <= tag_rd_cand[RD_OFFER*RD_BUF_W+:RD_BUF_W];
    if (tag_rd_push && tag_rd_push_slot)
      tag_rd_slot_q[1] <= tag_rd_cand[RD_OFFER*RD_BUF_W+:RD_BUF_W];
  end

  localparam [SRCS-1:0] SRC_OTHER_THAN_FUPD = ~(5'd1 << SRC_FUPD);
  wire [SRCS-1:0] tag_src_fupd_s1 = {SRCS{tag_fupd_held}} & SRC_OTHER_THAN_FUPD;
  wire tag_arb_enable_s1 = tag_init_done_q & ~tag_init_busy_q & ~tag_skid_valid_q;

  fl_tag_arb #(
      .BUILD(BUILD)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .arb_valid(tag_src_valid_s1),
      .arb_blocked({tag_lane_blocked_s1[LANES-1:RD_CANDS], ~|tag_rd_go} | tag_src_fupd_s1),
      .arb_enable(tag_arb_enable_s1),
      .arb_grant(tag_grant_s1)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_scrub_way_q <= {WAY_W{1'b0}};
    end else if (tag_grant_s1[SRC_MNT] && tag_mnt_scrub_s1 && (&tag_mnt_set_s1[SET_W-1:1])) begin
      tag_scrub_way_q <= tag_scrub_way_q + 1'b1;
    end
  end

  // granted request
  always @(*) begin
    tag_req_s1 = {REQ_W{1'b0}};
    if (tag_grant_s1[SRC_RD]) begin
      tag_req_s1[R_SRC+:MSRC_W]  = MSRC_READ;
      tag_req_s1[R_ADDR+:LA_W]   = tag_rd_addr_s1;
      tag_req_s1[R_SET+:SET_W]   = tag_rd_set_s1;
      tag_req_s1[R_PART+:PART_W] = tag_rd_part_s1;
      tag_req_s1[R_ROB+:ROB_W]   = tag_rd_rob_s1;
    end else if (tag_grant_s1[SRC_WR]) begin
      tag_req_s1[R_SRC+:MSRC_W] = MSRC_WRITE;
      tag_req_s1[R_ADDR+:LA_W] = tag_wr_addr_s1;
      tag_req_s1[R_SET+:SET_W] = tag_wr_set_s1;
      tag_req_s1[R_PART+:PART_W] = tag_wr_part_s1;
      tag_req_s1[R_WDB+:WDB_W] = tag_wr_wdb_s1;
      tag_req_s1[R_WFULL] = tag_wr_full_s1;
    end else if (tag_grant_s1[SRC_FUPD]) begin
      tag_req_s1[R_SRC+:MSRC_W] = MSRC_FILLUPD;
      tag_req_s1[R_ADDR+:LA_W]  = tag_fupd_addr_s1;
      tag_req_s1[R_SET+:SET_W]  = tag_fupd_set_s1;
      tag_req_s1[R_MWAY+:WAY_W] = tag_fupd_way_s1;
    end else if (tag_grant_s1[SRC_MNT]) begin
      tag_req_s1[R_SRC+:MSRC_W] = MSRC_MAINT;
      tag_req_s1[R_ADDR+:LA_W] = tag_mnt_addr_s1;
      tag_req_s1[R_SET+:SET_W] = tag_mnt_set_s1;
      tag_req_s1[R_PART+:PART_W] = tag_mnt_part_s1;
      tag_req_s1[R_MOP+:MOP_W] = tag_mnt_op_s1;
      tag_req_s1[R_MWAY+:WAY_W] = tag_mnt_scrub_s1 ? tag_scrub_way_q : tag_mnt_way_s1;
      tag_req_s1[R_MPART+:PART_W] = tag_mnt_part_s1;
      tag_req_s1[R_MONLY] = tag_mnt_only_s1;
    end else if (tag_grant_s1[SRC_PRB]) begin
      tag_req_s1[R_SRC+:MSRC_W]  = MSRC_PREFETCH;
      tag_req_s1[R_ADDR+:LA_W]   = tag_prb_addr_s1;
      tag_req_s1[R_SET+:SET_W]   = tag_prb_set_s1;
      tag_req_s1[R_PART+:PART_W] = tag_prb_part_s1;
    end
  end

endmodule
