module fl_axs_rob (
    clk,
    rst_n,
    rob_free_valid,
    rob_free_idx,
    alloc_fire,
    alloc_id,
    alloc_slot,
    slot_ids,
    slot_load,
    slot_load_id,
    alloc_beats,
    alloc_last,
    alloc_resp,
    alloc_addr,
    alloc_part,
    alloc_pipe,
    alloc_held,
    retry_valid,
    retry_addr,
    retry_part,
    retry_pipe,
    retry_idx,
    retry_fire,
    tag_rans_valid,
    tag_rans_rob,
    tag_rans_kind,
    tag_rans_resp,
    tag_rans_wake,
    tag_rans_now,
    tag_rans_quota,
    msh_free_evt,
    wbb_free_evt,
    wbb_prev_evt,
    wake_part,
    quota_wait,
    quota_wait_next,
    rob_quota_part,
    rob_mshr_part,
    read_limit,
    rob_full_kept,
    rob_full_grown,
    dat_rret_valid,
    axs_dret_ready,
    dat_rret_rob,
    dat_rret_data,
    dat_rret_resp,
    msh_rret_valid,
    axs_mret_ready,
    msh_rret_rob,
    msh_rret_data,
    msh_rret_resp,
    s_rvalid,
    s_rready,
    s_rid,
    s_rdata,
    s_rresp,
    s_rlast
);
  parameter integer BUILD = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  localparam integer SLOTS = SPLIT_BURSTS;
  localparam integer BEAT_W = 8;
  localparam integer ADDR_RAM_W = LA_W + PART_W + 1;

  // issue state of an entry
  localparam [1:0] ST_WAIT = 2'd0;
  localparam [1:0] ST_PARK = 2'd1;
  localparam [1:0] ST_RETRY = 2'd2;
  localparam [1:0] ST_HELD = 2'd3;

  input wire clk;
  input wire rst_n;

  output wire rob_free_valid;
  output wire [ROB_W-1:0] rob_free_idx;
  input wire alloc_fire;
  input wire [AXI_ID_W-1:0] alloc_id;
  input wire [SLOTS-1:0] alloc_slot;
  input wire [SLOTS*AXI_ID_W-1:0] slot_ids;
  input wire [SLOTS-1:0] slot_load;
  input wire [AXI_ID_W-1:0] slot_load_id;
  input wire [BEAT_W-1:0] alloc_beats;
  input wire alloc_last;
  input wire [1:0] alloc_resp;
  input wire [LA_W-1:0] alloc_addr;
  input wire [PART_W-1:0] alloc_part;
  input wire alloc_pipe;
  input wire alloc_held;

  output wire retry_valid;
  output wire [LA_W-1:0] retry_addr;
  output wire [PART_W-1:0] retry_part;
  output wire retry_pipe;
  output wire [ROB_W-1:0] retry_idx;
  input wire retry_fire;

  input wire [PIPES-1:0] tag_rans_valid;
  input wire [PIPES*ROB_W-1:0] tag_rans_rob;
  input wire [PIPES*2-1:0] tag_rans_kind;
  input wire [PIPES*2-1:0] tag_rans_resp;
  input wire [PIPES*WAKE_W-1:0] tag_rans_wake;
  input wire [PIPES-1:0] tag_rans_now;
  input wire [PIPES-1:0] tag_rans_quota;
  input wire msh_free_evt;
  input wire wbb_free_evt;
  input wire wbb_prev_evt;

  // partitions woken with msh_free_evt, and the quota hold per partition
  input wire [PARTS-1:0] wake_part;
  input wire [PARTS-1:0] quota_wait;
  input wire [PARTS-1:0] quota_wait_next;
  output reg [PARTS-1:0] rob_quota_part;
  output reg [PARTS-1:0] rob_mshr_part;

  // entries each partition may hold, and whether it holds that many next cycle without and with
  // an allocation of its own in this one
  input wire [PARTS*(ROB_W+1)-1:0] read_limit;
  output wire [PARTS-1:0] rob_full_kept;
  output wire [PARTS-1:0] rob_full_grown;

  input wire dat_rret_valid;
  output wire axs_dret_ready;
  input wire [ROB_W-1:0] dat_rret_rob;
  input wire [DATA_W-1:0] dat_rret_data;
  input wire [1:0] dat_rret_resp;
  input wire msh_rret_valid;
  output wire axs_mret_ready;
  input wire [ROB_W-1:0] msh_rret_rob;
  input wire [DATA_W-1:0] msh_rret_data;
  input wire [1:0] msh_rret_resp;

  output wire s_rvalid;
  input wire s_rready;
  output wire [AXI_ID_W-1:0] s_rid;
  output wire [DATA_W-1:0] s_rdata;
  output wire [1:0] s_rresp;
  output wire s_rlast;

  // entries
  reg [ROBS-1:0] ent_valid;
  reg [ROBS-1:0] ent_last;
  reg [ROBS-1:0] ent_nodata;
  reg [ROBS-1:0] ent_ready;
  reg [ROBS-1:0] ent_acc;
  reg [ROBS-1:0] ent_sent;
  reg [ROBS-1:0] ent_predv;
  reg [ROBS-1:0] ent_tail;
  reg [ROBS-1:0] ent_mark;
  reg [ROBS-1:0] ent_pwake;
  reg [AXI_ID_W-1:0] ent_id[0:ROBS-1];
  reg [BEAT_W-1:0] ent_beats[0:ROBS-1];
  reg [1:0] ent_resp[0:ROBS-1];
  reg [ROB_W-1:0] ent_next[0:ROBS-1];
  reg [1:0] ent_state[0:ROBS-1];
  reg [WAKE_W-1:0] ent_wake[0:ROBS-1];
  reg [PART_W-1:0] ent_part[0:ROBS-1];

  // entries held per partition
  localparam integer CNT_W = ROB_W + 1;
  reg [PARTS*CNT_W-1:0] rob_count_q;

  wire [WAKE_W-1:0] wake_evt;
  assign wake_evt[WAKE_MSHR] = msh_free_evt;
  assign wake_evt[WAKE_WBB]  = wbb_free_evt;

  // a write-back room rises a cycle after its event, so the answer check also takes the write-back
  // event of the cycle before
  wire [WAKE_W-1:0] ans_evt;
  assign ans_evt[WAKE_MSHR] = msh_free_evt;
  assign ans_evt[WAKE_WBB]  = wbb_free_evt | wbb_prev_evt;

  // r channel state
  reg r_active_q;
  reg [ROB_W-1:0] r_idx_q;
  reg [BEAT_W-1:0] r_left_q;
  reg [AXI_ID_W-1:0] r_id_q;
  reg [1:0] r_resp_q;
  reg r_last_q;
  reg r_nodata_q;
  reg r_first_q;
  reg [DATA_W-1:0] r_data_q;

  // successor of the line in R, which is the entry whose same-id predecessor it is
  reg r_succ_valid_q;
  reg [ROB_W-1:0] r_succ_idx_q;
  wire [DATA_W-1:0] ram_rdata;

  wire r_beat = r_active_q && s_rready;
  wire r_done = r_beat && (r_left_q == {BEAT_W{1'b0}});
  wire r_can_grant = !r_active_q || r_done;
  wire [PART_W-1:0] done_part = ent_part[r_idx_q];

  // preallocated free entry
  reg pre_valid_q;
  reg [ROB_W-1:0] pre_idx_q;
  reg [ROBS-1:0] pre_onehot;
  reg [ROB_W-1:0] free_pick_idx;
  integer i;

  // lowest set bit by a log-depth or of the bits below each position
  function automatic [ROBS-1:0] lower_any;
    input [ROBS-1:0] bits;
    integer span;
    begin
      lower_any = bits << 1;
      for (span = 1; span < ROBS; span = span * 2) begin
        lower_any = lower_any | (lower_any << span);
      end
    end
  endfunction

  function automatic [ROB_W-1:0] onehot_idx;
    input [ROBS-1:0] onehot;
    integer bit_index;
    begin
      onehot_idx = {ROB_W{1'b0}};
      for (bit_index = 0; bit_index < ROBS; bit_index = bit_index + 1) begin
        if (onehot[bit_index]) onehot_idx = onehot_idx | bit_index[ROB_W-1:0];
      end
    end
  endfunction

  always @(*) begin
    pre_onehot = {ROBS{1'b0}};
    pre_onehot[pre_idx_q] = pre_valid_q;
  end

  wire [ROBS-1:0] free_mask = ~ent_valid & ~pre_onehot;
  wire [ROBS-1:0] free_pick = free_mask & ~lower_any(free_mask);
  always @(*) free_pick_idx = onehot_idx(free_pick);

  assign rob_free_valid = pre_valid_q;
  assign rob_free_idx   = pre_idx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_valid_q <= 1'b0;
      pre_idx_q   <= {ROB_W{1'b0}};
    end else if (!pre_valid_q || alloc_fire) begin
      pre_valid_q <= |free_pick;
      pre_idx_q   <= free_pick_idx;
    end
  end

  // same-id tail of the new entry
  // A match bit per split slot and entry is kept in registers, written for a slot when it takes a
  // burst and for an entry when it is allocated, so that the split choice, which comes late, only
  // selects among the slots' tail vectors and their any bits. The bits of a free entry are stale
  // and are masked by ent_valid.
  wire [ROBS-1:0] alloc_onehot = {{(ROBS - 1) {1'b0}}, alloc_fire} << pre_idx_q;
  wire [ROBS-1:0] r_idx_onehot = {{(ROBS - 1) {1'b0}}, 1'b1} << r_idx_q;
  wire [ROBS-1:0] r_done_onehot = r_idx_onehot & {ROBS{r_done}};
  reg [SLOTS*ROBS-1:0] slot_match_q;
  reg [ROBS-1:0] load_match;
  reg [SLOTS-1:0] load_same;
  reg [SLOTS-1:0] alloc_same;
  reg [SLOTS*ROBS-1:0] slot_tail;
  reg [SLOTS-1:0] slot_tail_any;
  reg [SLOTS-1:0] slot_tail_kept;
  reg [ROBS-1:0] tail_hit;
  reg [ROB_W-1:0] tail_idx;
  integer s;
  integer t;
  always @(*) begin
    for (i = 0; i < ROBS; i = i + 1) begin
      load_match[i] = (ent_id[i] == slot_load_id);
    end
    for (s = 0; s < SLOTS; s = s + 1) begin
      load_same[s]  = (slot_ids[s*AXI_ID_W+:AXI_ID_W] == slot_load_id);
      alloc_same[s] = 1'b0;
      for (t = 0; t < SLOTS; t = t + 1) begin
        if (alloc_slot[t] && (slot_ids[s*AXI_ID_W+:AXI_ID_W] == slot_ids[t*AXI_ID_W+:AXI_ID_W])) begin
          alloc_same[s] = 1'b1;
        end
      end
    end
  end

  wire alloc_load_same = |(alloc_slot & load_same);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_match_q <= {(SLOTS * ROBS) {1'b0}};
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        for (i = 0; i < ROBS; i = i + 1) begin
          if (slot_load[s]) begin
            slot_match_q[s*ROBS+i] <= alloc_onehot[i] ? alloc_load_same : load_match[i];
          end else if (alloc_onehot[i]) begin
            slot_match_q[s*ROBS+i] <= alloc_same[s];
          end
        end
      end
    end
  end

  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      slot_tail[s*ROBS+:ROBS] = ent_valid & ent_tail & slot_match_q[s*ROBS+:ROBS];
      slot_tail_any[s] = |slot_tail[s*ROBS+:ROBS];
      slot_tail_kept[s] = |(slot_tail[s*ROBS+:ROBS] & ~r_idx_onehot);
    end
  end

  always @(*) begin
    tail_hit = {ROBS{1'b0}};
    for (s = 0; s < SLOTS; s = s + 1) begin
      if (alloc_slot[s]) tail_hit = tail_hit | slot_tail[s*ROBS+:ROBS];
    end
    tail_hit = tail_hit & ~r_done_onehot;
    tail_idx = onehot_idx(tail_hit);
  end

  wire tail_any = |(alloc_slot & (r_done ? slot_tail_kept : slot_tail_any));

  // The successor index is written into its predecessor a cycle after the allocation, from
  // registers of its own, because pre_idx_q also drives rob_free_idx and cannot take a load on
  // every entry. Reads of ent_next take the pending link in its place.
  reg link_valid_q;
  reg [ROB_W-1:0] link_pred_q;
  reg [ROB_W-1:0] link_idx_q;
  wire [ROBS-1:0] link_hit = {{(ROBS - 1) {1'b0}}, link_valid_q} << link_pred_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_valid_q <= 1'b0;
      link_pred_q  <= {ROB_W{1'b0}};
      link_idx_q   <= {ROB_W{1'b0}};
    end else begin
      link_valid_q <= alloc_fire && tail_any;
      if (alloc_fire) begin
        link_pred_q <= tail_idx;
        link_idx_q  <= pre_idx_q;
      end
    end
  end

  // address store for retries
  wire [ADDR_RAM_W-1:0] addr_ram_rdata;
  wire retry_pick_en;
  reg [ROB_W-1:0] retry_pick_idx;

  fl_ram_1r1w #(
      .DEPTH(ROBS),
      .WIDTH(ADDR_RAM_W)
  ) u_addr_ram (
      .clk  (clk),
      .wen  (alloc_fire),
      .waddr(pre_idx_q),
      .wdata({alloc_pipe, alloc_part, alloc_addr}),
      .ren  (retry_pick_en),
      .raddr(retry_pick_idx),
      .rdata(addr_ram_rdata)
  );

  // retry pick and hold; a held line joins the retries once its partition no longer waits
  // the pick is round-robin, so a woken entry is issued within one pass over the buffer
  reg [ROBS-1:0] retry_req;
  always @(*) begin
    for (i = 0; i < ROBS; i = i + 1) begin
      retry_req[i] = ent_valid[i] &&
          ((ent_state[i] == ST_RETRY) || ((ent_state[i] == ST_HELD) && !quota_wait[ent_part[i]]));
    end
  end

  wire [ROBS-1:0] retry_grant;
  wire [ROB_W-1:0] retry_grant_idx;
  wire retry_any;

  fl_axs_arb #(
      .N(ROBS)
  ) u_retry_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(retry_req),
      .advance(retry_pick_en),
      .grant(retry_grant),
      .grant_idx(retry_grant_idx),
      .any(retry_any)
  );

  always @(*) retry_pick_idx = retry_grant_idx;
  wire unused_retry = ^retry_grant;

  reg hold_valid_q;
  reg hold_first_q;
  reg [ROB_W-1:0] hold_idx_q;
  reg [ADDR_RAM_W-1:0] hold_q;

  // a held line picked just before its partition starts to wait goes back to held; the block bit
  // is registered from the next quota wait, so the retry valid gains one gate only
  reg hold_new_q;
  reg [PART_W-1:0] hold_part_q;
  reg hold_block_q;
  wire hold_cancel = hold_valid_q && hold_block_q;
  wire pick_new = (ent_state[retry_pick_idx] == ST_HELD);
  wire [PART_W-1:0] pick_part = ent_part[retry_pick_idx];
  wire hold_new_next = retry_pick_en ? pick_new : hold_new_q;
  wire [PART_W-1:0] hold_part_next = retry_pick_en ? pick_part : hold_part_q;

  // both outcomes of the block are formed before the pick enable, which comes late from the
  // pipe's ready, so that it only selects between them
  wire pick_block = pick_new && quota_wait_next[pick_part];
  wire keep_block = hold_new_q && quota_wait_next[hold_part_q];

  assign retry_pick_en = retry_any && (!hold_valid_q || retry_fire || hold_cancel);
  wire [ADDR_RAM_W-1:0] hold_word = hold_first_q ? addr_ram_rdata : hold_q;

  assign retry_valid = hold_valid_q && !hold_block_q;
  assign retry_idx   = hold_idx_q;
  assign retry_addr  = hold_word[LA_W-1:0];
  assign retry_part  = hold_word[LA_W+:PART_W];
  assign retry_pipe  = hold_word[ADDR_RAM_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_first_q <= 1'b0;
      hold_idx_q <= {ROB_W{1'b0}};
      hold_q <= {ADDR_RAM_W{1'b0}};
      hold_new_q <= 1'b0;
      hold_part_q <= {PART_W{1'b0}};
      hold_block_q <= 1'b0;
    end else begin
      if (hold_first_q) begin
        hold_q <= addr_ram_rdata;
      end
      hold_new_q   <= hold_new_next;
      hold_part_q  <= hold_part_next;
      hold_block_q <= retry_pick_en ? pick_block : keep_block;
      if (retry_pick_en) begin
        hold_valid_q <= 1'b1;
        hold_first_q <= 1'b1;
        hold_idx_q   <= retry_pick_idx;
      end else begin
        hold_first_q <= 1'b0;
        if (retry_fire || hold_cancel) begin
          hold_valid_q <= 1'b0;
        end
      end
    end
  end

  // partition turn: the turn stays with a partition that has lines outstanding until one of
  // them is sent, so a tenant with many ids cannot push a single-line reader behind all of them
  // while a partition is dominant, the lines of every other partition go first in its place,
  // because a turn held by a partition whose lines are out for long would rank the others'
  // lines with the dominant backlog
  reg [PART_W-1:0] r_turn_q;
  reg [PARTS-1:0] part_pend;
  reg [ROBS-1:0] r_in_turn;
  reg [PART_W-1:0] dom_part_q;
  reg dom_q;
  integer e;
  always @(*) begin
    part_pend = {PARTS{1'b0}};
    for (e = 0; e < ROBS; e = e + 1) begin
      r_in_turn[e] = dom_q ? (ent_part[e] != dom_part_q) : (ent_part[e] == r_turn_q);
      if (ent_valid[e] && !ent_sent[e]) begin
        part_pend[ent_part[e]] = 1'b1;
      end
    end
  end

  // line data returns

  // Each source has a receive buffer whose ready comes from its count. An empty buffer passes
  // the return through, so a hit bypasses into R in the cycle it arrives.
  localparam integer RET_W = ROB_W + DATA_W + 2;

  wire dret_valid;
  wire mret_valid;
  wire dret_take;
  wire mret_take;
  wire [RET_W-1:0] dret_head;
  wire [RET_W-1:0] mret_head;

  fl_rx_buf #(
      .WIDTH(RET_W)
  ) u_dret_buf (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(dat_rret_valid),
      .in_ready(axs_dret_ready),
      .in_data({dat_rret_resp, dat_rret_data, dat_rret_rob}),
      .out_valid(dret_valid),
      .out_ready(dret_take),
      .out_data(dret_head)
  );

  fl_rx_buf #(
      .WIDTH(RET_W)
  ) u_mret_buf (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(msh_rret_valid),
      .in_ready(axs_mret_ready),
      .in_data({msh_rret_resp, msh_rret_data, msh_rret_rob}),
      .out_valid(mret_valid),
      .out_ready(mret_take),
      .out_data(mret_head)
  );

  wire [ROB_W-1:0] dret_rob = dret_head[0+:ROB_W];
  wire [DATA_W-1:0] dret_data = dret_head[ROB_W+:DATA_W];
  wire [1:0] dret_resp = dret_head[ROB_W+DATA_W+:2];
  wire [ROB_W-1:0] mret_rob = mret_head[0+:ROB_W];
  wire [DATA_W-1:0] mret_data = mret_head[ROB_W+:DATA_W];
  wire [1:0] mret_resp = mret_head[ROB_W+DATA_W+:2];

  // one write port for both heads; a line that heads its id in the partition holding the r turn,
  // or outside a dominant partition, goes first, otherwise hits and misses alternate
  reg ret_turn_q;
  wire [ROBS-1:0] ret_first = r_in_turn & ~ent_predv;
  wire dat_first = ret_first[dret_rob];
  wire msh_first = ret_first[mret_rob];
  wire ret_pick_msh = (msh_first != dat_first) ? msh_first : ret_turn_q;
  wire ret_dat = dret_valid && (!mret_valid || !ret_pick_msh);
  wire ret_msh = mret_valid && (!dret_valid || ret_pick_msh);
  wire ret_fire = ret_dat || ret_msh;
  wire [ROB_W-1:0] ret_idx = ret_msh ? mret_rob : dret_rob;
  wire [DATA_W-1:0] ret_data = ret_msh ? mret_data : dret_data;
  wire [1:0] ret_resp = ret_msh ? mret_resp : dret_resp;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ret_turn_q <= 1'b0;
    end else if (dret_valid && mret_valid) begin
      ret_turn_q <= !ret_pick_msh;
    end
  end

  // r grant among ready heads; a successor of the line finishing now counts as head
  // a hit's data can come back while its commit is still held in stage 5, so a line also
  // waits for its answer, which keeps r after the commit and the entry live until answered
  // the successor counts as head whenever R sends its last beat if ready; every use of the
  // grant is gated by r_can_grant, so s_rready only reaches the load enables
  wire r_done_if_ready = r_active_q && (r_left_q == {BEAT_W{1'b0}});
  wire [ROBS-1:0] r_succ_onehot = {{(ROBS - 1) {1'b0}}, r_succ_valid_q} << r_succ_idx_q;
  reg [ROBS-1:0] r_cand;
  reg [ROBS-1:0] ent_head;
  always @(*) begin
    for (i = 0; i < ROBS; i = i + 1) begin
      ent_head[i] = !ent_predv[i] || (r_done_if_ready && r_succ_onehot[i]);
      r_cand[i]   = ent_valid[i] && ent_ready[i] && ent_acc[i] && !ent_sent[i] && ent_head[i];
    end
  end

  wire [ROBS-1:0] r_cand_turn = r_cand & r_in_turn;
  wire r_turn_any;

  wire [ROBS-1:0] r_grant;
  wire [ROB_W-1:0] r_grant_idx;
  wire r_cand_any;

  // R takes, in this order: a ready line of the turn partition, a head of the turn partition,
  // the head that the write port leaves, a ready line of another partition, the head at the
  // port. A head loaded into R without the port leaves its buffer without a data RAM write, so
  // two lines leave the buffers in that cycle and a backlog waits in the data RAM, where lines
  // of the turn partition pass it, instead of in the buffers and the return queues behind them.
  wire dat_succ = r_succ_valid_q && (r_succ_idx_q == dret_rob);
  wire msh_succ = r_succ_valid_q && (r_succ_idx_q == mret_rob);
  wire dat_head = !ent_predv[dret_rob] || (r_done_if_ready && dat_succ);
  wire msh_head = !ent_predv[mret_rob] || (r_done_if_ready && msh_succ);
  wire dat_ok = dret_valid && ent_valid[dret_rob] && ent_acc[dret_rob] && !ent_sent[dret_rob] &&
      dat_head;
  wire msh_ok = mret_valid && ent_valid[mret_rob] && ent_acc[mret_rob] && !ent_sent[mret_rob] &&
      msh_head;
  wire dat_ok_turn = dat_ok && r_in_turn[dret_rob];
  wire msh_ok_turn = msh_ok && r_in_turn[mret_rob];
  wire dat_ok_left = dat_ok && ret_msh;
  wire msh_ok_left = msh_ok && ret_dat;
  wire ret_ok_turn = dat_ok_turn || msh_ok_turn;
  wire ret_ok_left = dat_ok_left || msh_ok_left;
  wire ret_ok_any = dat_ok || msh_ok;
  wire byp_msh_turn = msh_ok_turn && (!dat_ok_turn || ret_dat);

  wire r_bypass = r_can_grant && !r_turn_any &&
      (ret_ok_turn || ret_ok_left || (!r_cand_any && ret_ok_any));
  wire r_grant_ram = r_can_grant && (r_turn_any || (r_cand_any && !ret_ok_turn && !ret_ok_left));

  // head taken by a bypass, formed without the bypass so that it only steers the field muxes
  wire byp_sel_msh = ret_ok_turn ? byp_msh_turn : ret_ok_left ? msh_ok_left : msh_ok;
  wire r_byp_msh = r_bypass && byp_sel_msh;
  wire r_byp_dat = r_bypass && !byp_sel_msh;
  wire [ROB_W-1:0] byp_idx = byp_sel_msh ? mret_rob : dret_rob;

  assign dret_take = ret_dat || r_byp_dat;
  assign mret_take = ret_msh || r_byp_msh;

  fl_axs_turn_arb #(
      .N(ROBS)
  ) u_r_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req_turn(r_cand_turn),
      .req_all(r_cand),
      .advance(r_grant_ram),
      .turn_any(r_turn_any),
      .grant(r_grant),
      .grant_idx(r_grant_idx),
      .any(r_cand_any)
  );

  wire r_load = r_grant_ram || r_bypass;
  wire [ROB_W-1:0] r_load_idx = r_grant_ram ? r_grant_idx : byp_idx;
  wire r_load_turn = r_grant_ram ? r_turn_any : (r_bypass && ret_ok_turn);

  // fields of the grant by an and-or over its one-hot, and of both heads by their indexes; the
  // late choice between them is the last mux before the r registers
  localparam integer FIELD_W = BEAT_W + AXI_ID_W + 4;
  wire [ROBS-1:0] byp_onehot = {{(ROBS - 1) {1'b0}}, 1'b1} << byp_idx;
  wire [ROBS-1:0] r_load_onehot = r_grant_ram ? r_grant : byp_onehot;
  reg [FIELD_W-1:0] r_grant_fields;
  always @(*) begin
    r_grant_fields = {FIELD_W{1'b0}};
    for (i = 0; i < ROBS; i = i + 1) begin
      if (r_grant[i]) begin
        r_grant_fields = r_grant_fields | {ent_beats[i], ent_id[i], ent_last[i], ent_resp[i], ent_nodata[i]};
      end
    end
  end

  wire [BEAT_W-1:0] r_grant_beats = r_grant_fields[FIELD_W-1-:BEAT_W];
  wire [AXI_ID_W-1:0] r_grant_id = r_grant_fields[4+:AXI_ID_W];
  wire r_grant_last = r_grant_fields[3];
  wire [1:0] r_grant_resp = r_grant_fields[2:1];
  wire r_grant_nodata = r_grant_fields[0];

  wire [BEAT_W-1:0] byp_beats = byp_sel_msh ? ent_beats[mret_rob] : ent_beats[dret_rob];
  wire [AXI_ID_W-1:0] byp_id = byp_sel_msh ? ent_id[mret_rob] : ent_id[dret_rob];
  wire byp_last = byp_sel_msh ? ent_last[mret_rob] : ent_last[dret_rob];
  wire [DATA_W-1:0] byp_data = byp_sel_msh ? mret_data : dret_data;
  wire [1:0] byp_resp = byp_sel_msh ? mret_resp : dret_resp;

  wire [BEAT_W-1:0] r_load_beats = r_grant_ram ? r_grant_beats : byp_beats;
  wire [AXI_ID_W-1:0] r_load_id = r_grant_ram ? r_grant_id : byp_id;
  wire r_load_last = r_grant_ram ? r_grant_last : byp_last;

  // successor of the granted line and of each head, which an allocation behind it in the same
  // cycle becomes
  reg grant_linked;
  reg grant_tail_hit;
  reg grant_link_now;
  reg [ROB_W-1:0] grant_next;
  always @(*) begin
    grant_linked = 1'b0;
    grant_tail_hit = 1'b0;
    grant_link_now = 1'b0;
    grant_next = {ROB_W{1'b0}};
    for (i = 0; i < ROBS; i = i + 1) begin
      if (r_grant[i]) begin
        grant_linked = grant_linked | !ent_tail[i];
        grant_tail_hit = grant_tail_hit | tail_hit[i];
        grant_link_now = grant_link_now | link_hit[i];
        grant_next = grant_next | ent_next[i];
      end
    end
  end

  wire grant_succ_valid = grant_linked || (alloc_fire && grant_tail_hit);
  wire [ROB_W-1:0] grant_succ_idx = !grant_linked ? pre_idx_q : grant_link_now ? link_idx_q : grant_next;

  wire dat_linked = !ent_tail[dret_rob];
  wire msh_linked = !ent_tail[mret_rob];
  // ids of both heads and of the line in R against every slot
  reg [SLOTS-1:0] dat_slot_match;
  reg [SLOTS-1:0] msh_slot_match;
  reg [SLOTS-1:0] r_slot_match;
  always @(*) begin
    for (s = 0; s < SLOTS; s = s + 1) begin
      dat_slot_match[s] = (ent_id[dret_rob] == slot_ids[s*AXI_ID_W+:AXI_ID_W]);
      msh_slot_match[s] = (ent_id[mret_rob] == slot_ids[s*AXI_ID_W+:AXI_ID_W]);
      r_slot_match[s]   = (r_id_q == slot_ids[s*AXI_ID_W+:AXI_ID_W]);
    end
  end

  wire dat_tail_hit = !dat_linked && (|(alloc_slot & dat_slot_match));
  wire msh_tail_hit = !msh_linked && (|(alloc_slot & msh_slot_match));
  wire [ROB_W-1:0] dat_next = (link_valid_q && (link_pred_q == dret_rob)) ? link_idx_q : ent_next[dret_rob];
  wire [ROB_W-1:0] msh_next = (link_valid_q && (link_pred_q == mret_rob)) ? link_idx_q : ent_next[mret_rob];
  wire byp_linked = byp_sel_msh ? msh_linked : dat_linked;
  wire byp_tail_hit = byp_sel_msh ? msh_tail_hit : dat_tail_hit;
  wire [ROB_W-1:0] byp_next = byp_sel_msh ? msh_next : dat_next;
  wire byp_succ_valid = byp_linked || (alloc_fire && byp_tail_hit);
  wire [ROB_W-1:0] byp_succ_idx = byp_linked ? byp_next : pre_idx_q;

  // the line in R stays the tail of its id until a successor is allocated
  wire r_tail_hit = !r_succ_valid_q && (|(alloc_slot & r_slot_match));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_succ_valid_q <= 1'b0;
      r_succ_idx_q   <= {ROB_W{1'b0}};
    end else if (r_load) begin
      r_succ_valid_q <= r_grant_ram ? grant_succ_valid : byp_succ_valid;
      r_succ_idx_q   <= r_grant_ram ? grant_succ_idx : byp_succ_idx;
    end else if (alloc_fire && r_tail_hit) begin
      r_succ_valid_q <= 1'b1;
      r_succ_idx_q   <= pre_idx_q;
    end
  end

  // Dominant partition: a majority count over the lines that leave R with another line behind
  // them, up for the counted partition and down for any other, which takes the count over at
  // zero. A line that leaves R idle while no other partition has lines outstanding counts down,
  // so that a tenant that had R to itself is not dominant when another one starts, and the count
  // is cleared once the counted partition holds no entry. The lines of the other partitions go
  // ahead of a dominant partition's, so a streaming tenant gets the lines that the others leave,
  // and loses the count once they take more.
  localparam integer DOM_W = 4;
  localparam [DOM_W-1:0] DOM_MAX = {DOM_W{1'b1}};
  localparam [DOM_W-1:0] DOM_HOLD = 4'd8;

  reg [DOM_W-1:0] dom_count_q;
  reg [DOM_W-1:0] dom_count_next;
  wire [PARTS-1:0] done_onehot = {{(PARTS - 1) {1'b0}}, 1'b1} << done_part;
  wire done_alone = !(|(part_pend & ~done_onehot));
  wire dom_step = r_done && r_load;
  wire dom_decay = r_done && !r_load && done_alone;
  wire dom_same = (done_part == dom_part_q);
  wire dom_zero = (dom_count_q == {DOM_W{1'b0}});
  wire dom_new = dom_step && !dom_same && dom_zero;
  wire dom_empty = (rob_count_q[dom_part_q*CNT_W+:CNT_W] == {CNT_W{1'b0}});

  always @(*) begin
    dom_count_next = dom_count_q;
    if (dom_step) begin
      if (dom_same) begin
        if (dom_count_q != DOM_MAX) dom_count_next = dom_count_q + 4'd1;
      end else if (dom_zero) begin
        dom_count_next = 4'd1;
      end else begin
        dom_count_next = dom_count_q - 4'd1;
      end
    end else if (dom_decay && !dom_zero) begin
      dom_count_next = dom_count_q - 4'd1;
    end
    if (dom_empty && !dom_new) dom_count_next = {DOM_W{1'b0}};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dom_part_q  <= {PART_W{1'b0}};
      dom_count_q <= {DOM_W{1'b0}};
      dom_q       <= 1'b0;
    end else begin
      if (dom_new) begin
        dom_part_q <= done_part;
      end
      dom_count_q <= dom_count_next;
      dom_q       <= (dom_count_next >= DOM_HOLD);
    end
  end

  // next partition with lines outstanding after the turn, the turn itself last
  reg [PART_W-1:0] r_turn_next;
  reg [PART_W-1:0] r_turn_try;
  reg r_turn_found;
  integer n;
  always @(*) begin
    r_turn_next  = r_turn_q;
    r_turn_found = 1'b0;
    for (n = 1; n <= PARTS; n = n + 1) begin
      r_turn_try = r_turn_q + n[PART_W-1:0];
      if (!r_turn_found && part_pend[r_turn_try]) begin
        r_turn_next  = r_turn_try;
        r_turn_found = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_turn_q <= {PART_W{1'b0}};
    end else if (r_load_turn || !part_pend[r_turn_q]) begin
      r_turn_q <= r_turn_next;
    end
  end

  fl_ram_1r1w #(
      .DEPTH(ROBS),
      .WIDTH(DATA_W)
  ) u_data_ram (
      .clk  (clk),
      .wen  (ret_fire),
      .waddr(ret_idx),
      .wdata(ret_data),
      .ren  (r_grant_ram),
      .raddr(r_grant_idx),
      .rdata(ram_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_active_q <= 1'b0;
      r_idx_q <= {ROB_W{1'b0}};
      r_left_q <= {BEAT_W{1'b0}};
      r_id_q <= {AXI_ID_W{1'b0}};
      r_resp_q <= RESP_OKAY;
      r_last_q <= 1'b0;
      r_nodata_q <= 1'b0;
      r_first_q <= 1'b0;
      r_data_q <= {DATA_W{1'b0}};
    end else begin
      if (r_first_q) begin
        r_data_q <= ram_rdata;
      end
      r_first_q <= 1'b0;
      if (r_beat) begin
        r_left_q <= r_left_q - 8'd1;
      end
      if (r_done) begin
        r_active_q <= 1'b0;
      end
      if (r_load) begin
        r_active_q <= 1'b1;
        r_idx_q <= r_load_idx;
        r_left_q <= r_load_beats;
        r_id_q <= r_load_id;
        r_last_q <= r_load_last;
        r_first_q <= r_grant_ram;
        if (r_grant_ram) begin
          r_resp_q   <= r_grant_resp;
          r_nodata_q <= r_grant_nodata;
        end else begin
          r_resp_q   <= byp_resp;
          r_nodata_q <= 1'b0;
          r_data_q   <= byp_data;
        end
      end
    end
  end

  assign s_rvalid = r_active_q;
  assign s_rid = r_id_q;
  assign s_rresp = r_resp_q;
  assign s_rlast = r_last_q && (r_left_q == {BEAT_W{1'b0}});
  assign s_rdata = r_nodata_q ? {DATA_W{1'b0}} : r_first_q ? ram_rdata : r_data_q;

  // a refusal that already saw its wake event retries at once
  // a refusal on the partition's MSHR_MAX waits for a release of its own partition instead of any
  // release, and one on its WB_MAX for a write-back buffer event; both ignore now, because the
  // room was judged at commit and only the events that the answer check takes can be missing
  // from it
  localparam [WAKE_W-1:0] WAKE_NO_MSHR = ~({{(WAKE_W - 1) {1'b0}}, 1'b1} << WAKE_MSHR);
  wire rel_evt = msh_free_evt;
  reg [PIPES-1:0] ans_retry;
  reg [PIPES-1:0] ans_own_rel;
  reg [PIPES-1:0] ans_mshr;
  reg [ROBS-1:0] ent_own_rel;
  always @(*) begin
    for (i = 0; i < PIPES; i = i + 1) begin
      ans_mshr[i] = tag_rans_quota[i] && tag_rans_wake[i*WAKE_W+WAKE_MSHR];
      ans_own_rel[i] = ans_mshr[i] && rel_evt && wake_part[ent_part[tag_rans_rob[i*ROB_W+:ROB_W]]];
      ans_retry[i] = tag_rans_quota[i] ?
          (ans_own_rel[i] || (|(tag_rans_wake[i*WAKE_W+:WAKE_W] & WAKE_NO_MSHR & ans_evt))) :
          (tag_rans_now[i] || (|(tag_rans_wake[i*WAKE_W+:WAKE_W] & ans_evt)));
    end
    for (i = 0; i < ROBS; i = i + 1) begin
      ent_own_rel[i] = ent_pwake[i] && rel_evt && wake_part[ent_part[i]];
    end
  end

  // marked lines per partition, and those waiting for an mshr of their partition
  integer q;
  always @(*) begin
    rob_quota_part = {PARTS{1'b0}};
    rob_mshr_part  = {PARTS{1'b0}};
    for (q = 0; q < PARTS; q = q + 1) begin
      for (i = 0; i < ROBS; i = i + 1) begin
        if (ent_mark[i] && (ent_part[i] == q[PART_W-1:0])) rob_quota_part[q] = 1'b1;
        if (ent_mark[i] && ent_pwake[i] && (ent_part[i] == q[PART_W-1:0])) rob_mshr_part[q] = 1'b1;
      end
    end
  end

  // entries held per partition, with both outcomes of the allocation formed first; the split
  // slots register the full bit of their own partition from them
  reg [PARTS*CNT_W-1:0] count_kept;
  reg [PARTS*CNT_W-1:0] count_grown;
  reg [PARTS-1:0] full_kept;
  reg [PARTS-1:0] full_grown;
  reg [PARTS-1:0] alloc_here;
  integer c;
  always @(*) begin
    for (c = 0; c < PARTS; c = c + 1) begin
      count_kept[c*CNT_W+:CNT_W] = rob_count_q[c*CNT_W+:CNT_W] -
          {{(CNT_W - 1) {1'b0}}, r_done && (done_part == c[PART_W-1:0])};
      count_grown[c*CNT_W+:CNT_W] = count_kept[c*CNT_W+:CNT_W] + {{(CNT_W - 1) {1'b0}}, 1'b1};
      full_kept[c] = (count_kept[c*CNT_W+:CNT_W] >= read_limit[c*CNT_W+:CNT_W]);
      full_grown[c] = (count_grown[c*CNT_W+:CNT_W] >= read_limit[c*CNT_W+:CNT_W]);
      alloc_here[c] = alloc_fire && (alloc_part == c[PART_W-1:0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_count_q <= {(PARTS * CNT_W) {1'b0}};
    end else begin
      for (c = 0; c < PARTS; c = c + 1) begin
        rob_count_q[c*CNT_W+:CNT_W] <= alloc_here[c] ? count_grown[c*CNT_W+:CNT_W] : count_kept[c*CNT_W+:CNT_W];
      end
    end
  end

  assign rob_full_kept  = full_kept;
  assign rob_full_grown = full_grown;

  // entry updates
  integer p;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_valid  <= {ROBS{1'b0}};
      ent_last   <= {ROBS{1'b0}};
      ent_nodata <= {ROBS{1'b0}};
      ent_ready  <= {ROBS{1'b0}};
      ent_acc    <= {ROBS{1'b0}};
      ent_sent   <= {ROBS{1'b0}};
      ent_predv  <= {ROBS{1'b0}};
      ent_tail   <= {ROBS{1'b0}};
      ent_mark   <= {ROBS{1'b0}};
      ent_pwake  <= {ROBS{1'b0}};
      for (i = 0; i < ROBS; i = i + 1) begin
        ent_id[i] <= {AXI_ID_W{1'b0}};
        ent_beats[i] <= {BEAT_W{1'b0}};
        ent_resp[i] <= RESP_OKAY;
        ent_next[i] <= {ROB_W{1'b0}};
        ent_state[i] <= ST_WAIT;
        ent_wake[i] <= {WAKE_W{1'b0}};
        ent_part[i] <= {PART_W{1'b0}};
      end
    end else begin
      // wake parked entries
      for (i = 0; i < ROBS; i = i + 1) begin
        if ((ent_state[i] == ST_PARK) && ((|(ent_wake[i] & wake_evt)) || ent_own_rel[i])) begin
          ent_state[i] <= ST_RETRY;
        end
      end

      if (retry_pick_en) begin
        ent_state[retry_pick_idx] <= ST_WAIT;
      end
      if (hold_cancel) begin
        ent_state[hold_idx_q] <= ST_HELD;
      end

      // answers from the pipes
      for (p = 0; p < PIPES; p = p + 1) begin
        if (tag_rans_valid[p]) begin
          if (tag_rans_kind[p*2+:2] != RANS_REFUSE) begin
            ent_acc[tag_rans_rob[p*ROB_W+:ROB_W]]  <= 1'b1;
            ent_mark[tag_rans_rob[p*ROB_W+:ROB_W]] <= 1'b0;
          end
          if (tag_rans_kind[p*2+:2] == RANS_ERROR) begin
            ent_ready[tag_rans_rob[p*ROB_W+:ROB_W]]  <= 1'b1;
            ent_nodata[tag_rans_rob[p*ROB_W+:ROB_W]] <= 1'b1;
            ent_resp[tag_rans_rob[p*ROB_W+:ROB_W]]   <= tag_rans_resp[p*2+:2];
          end else if (tag_rans_kind[p*2+:2] == RANS_REFUSE) begin
            ent_wake[tag_rans_rob[p*ROB_W+:ROB_W]] <= tag_rans_quota[p] ?
                (tag_rans_wake[p*WAKE_W+:WAKE_W] & WAKE_NO_MSHR) : tag_rans_wake[p*WAKE_W+:WAKE_W];
            ent_pwake[tag_rans_rob[p*ROB_W+:ROB_W]] <= ans_mshr[p];
            ent_state[tag_rans_rob[p*ROB_W+:ROB_W]] <= ans_retry[p] ? ST_RETRY : ST_PARK;
            if (tag_rans_quota[p]) begin
              ent_mark[tag_rans_rob[p*ROB_W+:ROB_W]] <= 1'b1;
            end
          end
        end
      end

      // line data
      if (ret_fire) begin
        ent_ready[ret_idx] <= 1'b1;
        ent_resp[ret_idx]  <= ret_resp;
      end

      // r grant and release
      if (r_load) begin
        ent_sent <= ent_sent | r_load_onehot;
      end
      if (r_done) begin
        ent_valid[r_idx_q] <= 1'b0;
        ent_tail[r_idx_q]  <= 1'b0;
        if (r_succ_valid_q) begin
          ent_predv[r_succ_idx_q] <= 1'b0;
        end
      end

      if (link_valid_q) begin
        ent_next[link_pred_q] <= link_idx_q;
      end

      // allocation
      if (alloc_fire) begin
        ent_valid[pre_idx_q] <= 1'b1;
        ent_id[pre_idx_q] <= alloc_id;
        ent_part[pre_idx_q] <= alloc_part;
        ent_beats[pre_idx_q] <= alloc_beats;
        ent_last[pre_idx_q] <= alloc_last;
        ent_sent[pre_idx_q] <= 1'b0;
        ent_tail[pre_idx_q] <= 1'b1;
        ent_predv[pre_idx_q] <= tail_any;
        ent_state[pre_idx_q] <= alloc_held ? ST_HELD : ST_WAIT;
        ent_pwake[pre_idx_q] <= 1'b0;
        ent_resp[pre_idx_q] <= alloc_resp;
        ent_ready[pre_idx_q] <= (alloc_resp != RESP_OKAY);
        ent_acc[pre_idx_q] <= (alloc_resp != RESP_OKAY);
        ent_nodata[pre_idx_q] <= (alloc_resp != RESP_OKAY);
        for (i = 0; i < ROBS; i = i + 1) begin
          if (tail_hit[i]) ent_tail[i] <= 1'b0;
        end
      end
    end
  end

endmodule
