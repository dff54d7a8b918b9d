module fl_axs_rsplit (
    clk,
    rst_n,
    port_ready,
    s_arvalid,
    s_arready,
    s_arid,
    s_araddr,
    s_arlen,
    s_arsize,
    s_arburst,
    s_aruser,
    axs_rd_valid,
    tag_rd_ready,
    axs_rd_addr,
    axs_rd_part,
    axs_rd_rob,
    rob_free_valid,
    rob_free_idx,
    alloc_fire,
    alloc_id,
    alloc_slot,
    slot_ids,
    slot_load,
    alloc_beats,
    alloc_last,
    alloc_resp,
    alloc_addr,
    alloc_part,
    alloc_pipe,
    alloc_held,
    quota_wait,
    rob_full_kept,
    rob_full_grown,
    retry_valid,
    retry_addr,
    retry_part,
    retry_pipe,
    retry_idx,
    retry_fire,
    ar_misroute
);
  parameter integer BUILD = 0;
  parameter integer SLICE = 0;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  localparam integer SLOTS = SPLIT_BURSTS;
  localparam integer SLOT_W = $clog2(SLOTS);
  localparam integer BEAT_W = 8;
  localparam integer RUN_W = BEAT_W + 1;
  localparam [1:0] BURST_FIXED = 2'd0;
  localparam [1:0] BURST_INCR = 2'd1;
  localparam [1:0] BURST_WRAP = 2'd2;
  localparam integer LPG_W = PAGE_W - OFF_W;

  input wire clk;
  input wire rst_n;
  input wire port_ready;

  input wire s_arvalid;
  output wire s_arready;
  input wire [AXI_ID_W-1:0] s_arid;
  input wire [PA_W-1:0] s_araddr;
  input wire [7:0] s_arlen;
  input wire [2:0] s_arsize;
  input wire [1:0] s_arburst;
  input wire [AXI_USER_W-1:0] s_aruser;

  output wire [PIPES-1:0] axs_rd_valid;
  input wire [PIPES-1:0] tag_rd_ready;
  output wire [PIPES*LA_W-1:0] axs_rd_addr;
  output wire [PIPES*PART_W-1:0] axs_rd_part;
  output wire [PIPES*ROB_W-1:0] axs_rd_rob;

  input wire rob_free_valid;
  input wire [ROB_W-1:0] rob_free_idx;
  output wire alloc_fire;
  output wire [AXI_ID_W-1:0] alloc_id;
  output wire [SLOTS-1:0] alloc_slot;
  output wire [SLOTS*AXI_ID_W-1:0] slot_ids;
  output wire [SLOTS-1:0] slot_load;
  output wire [BEAT_W-1:0] alloc_beats;
  output wire alloc_last;
  output wire [1:0] alloc_resp;
  output wire [LA_W-1:0] alloc_addr;
  output wire [PART_W-1:0] alloc_part;
  output wire alloc_pipe;
  output wire alloc_held;
  input wire [PARTS-1:0] quota_wait;
  input wire [PARTS-1:0] rob_full_kept;
  input wire [PARTS-1:0] rob_full_grown;

  input wire retry_valid;
  input wire [LA_W-1:0] retry_addr;
  input wire [PART_W-1:0] retry_part;
  input wire retry_pipe;
  input wire [ROB_W-1:0] retry_idx;
  output wire retry_fire;
  output wire ar_misroute;

  // burst slots
  reg [SLOTS-1:0] slot_valid;
  reg [SLOTS-1:0] slot_pipe;
  reg [SLOTS-1:0] slot_whole;
  reg [AXI_ID_W-1:0] slot_id[0:SLOTS-1];
  reg [PA_W-1:0] slot_addr[0:SLOTS-1];
  reg [BEAT_W-1:0] slot_left[0:SLOTS-1];
  reg [2:0] slot_size[0:SLOTS-1];
  reg [LPG_W-1:0] slot_wmask[0:SLOTS-1];
  reg [1:0] slot_resp[0:SLOTS-1];
  reg [PART_W-1:0] slot_part[0:SLOTS-1];
  reg [SLOTS-1:0] slot_wait[0:SLOTS-1];

  // ar acceptance
  reg [SLOTS-1:0] free_pick;
  integer i;
  always @(*) begin
    free_pick = {SLOTS{1'b0}};
    for (i = SLOTS - 1; i >= 0; i = i - 1) begin
      if (!slot_valid[i]) begin
        free_pick = {SLOTS{1'b0}};
        free_pick[i] = 1'b1;
      end
    end
  end

  assign s_arready = port_ready && !(&slot_valid);
  wire ar_fire = s_arvalid && s_arready;

  wire [SLICE_W-1:0] ar_slice;
  fl_slice_hash #(
      .BUILD(BUILD)
  ) u_ar_slice (
      .addr (s_araddr),
      .slice(ar_slice)
  );

  wire [SET_W-1:0] ar_set;
  fl_set_hash #(
      .BUILD(BUILD)
  ) u_ar_set (
      .line_addr(s_araddr[PA_W-1:OFF_W]),
      .set(ar_set)
  );

  wire ar_wrap = (s_arburst == BURST_WRAP);
  wire ar_incr = (s_arburst == BURST_INCR);

  // last byte of an incr burst, relative to its page
  wire [PAGE_W+2:0] ar_beat_mask = (({{(PAGE_W + 2) {1'b0}}, 1'b1} << s_arsize) - 1'b1);
  wire [PAGE_W+2:0] ar_last = (({3'd0, s_araddr[PAGE_W-1:0]} & ~ar_beat_mask) +
      ({{(PAGE_W - 5) {1'b0}}, s_arlen} << s_arsize)) | ar_beat_mask;
  wire ar_cross = ar_incr && (|ar_last[PAGE_W+2:PAGE_W]);
  wire ar_wrap_unaligned = ar_wrap && (|(s_araddr[OFF_W-1:0] & ar_beat_mask[OFF_W-1:0]));
  wire ar_wrap_len_ok = (s_arlen == 8'd1) || (s_arlen == 8'd3) || (s_arlen == 8'd7) ||
      (s_arlen == 8'd15);
  wire ar_misrouted = (ar_slice != SLICE[SLICE_W-1:0]);
  assign ar_misroute = ar_fire && ar_misrouted;
  wire ar_bad = (s_arburst == BURST_FIXED) || (s_arburst == 2'd3) || (s_arsize > 3'd6) ||
      (ar_wrap && !ar_wrap_len_ok) || ar_wrap_unaligned || ar_cross;
  wire [1:0] ar_resp = ar_misrouted ? RESP_DECERR : ar_bad ? RESP_SLVERR : RESP_OKAY;

  // wrap container, in bytes minus one
  wire [10:0] ar_cont = ({7'd0, s_arlen[3:0]} << s_arsize) | ((11'd1 << s_arsize) - 11'd1);
  wire ar_small_wrap = ar_wrap && (ar_cont[10:OFF_W] == 5'd0);
  wire [LPG_W-1:0] ar_wmask = ar_wrap ? {1'b0, ar_cont[10:OFF_W]} : {LPG_W{1'b1}};

  // split arbitration
  // a line of a partition that waits on its MSHR_MAX is split into a held reorder-buffer entry
  // in its partition's turn without a line request, so its burst does not keep the slot; it still
  // waits for room in its pipe, so that every turn toward a pipe comes in a cycle in which all
  // lines for that pipe compete
  wire [SLOTS-1:0] slot_head;
  wire [SLOTS-1:0] slot_err;
  wire [SLOTS-1:0] slot_held;
  wire [SLOTS-1:0] slot_room;
  wire [SLOTS-1:0] slot_go;
  reg [SLOTS-1:0] slot_full_q;
  wire [PIPES-1:0] pipe_room;
  wire [SLOTS-1:0] port_cand;
  wire [SLOTS-1:0] port_new;
  genvar g;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_cand
      assign slot_head[g] = slot_valid[g] && !(|(slot_wait[g] & slot_valid));
      assign slot_err[g]  = (slot_resp[g] != RESP_OKAY);
      assign slot_held[g] = quota_wait[slot_part[g]];
      assign slot_room[g] = rob_free_valid && !slot_full_q[g];
      assign slot_go[g]   = pipe_room[slot_pipe[g]];
      assign port_cand[g] = slot_head[g] && !slot_err[g] && slot_room[g] && slot_go[g];
      assign port_new[g]  = port_cand[g] && !slot_held[g];
    end
  endgenerate

  // partitions take turns, then bursts of one partition round-robin
  // the rank of a slot is, in order: whether its partition had two of the last three turns of the
  // port, whether its pipe took the last turn, and the distance of its partition from the last
  // partition served toward its pipe
  // the first keeps the second line in a row of a partition that reads now and then from waiting
  // for one that streams; the others keep a partition whose pipe has room only now and then from
  // being passed in every such cycle by the partitions of the other pipe, or by those of its own
  // pipe that come after the last one served across the port
  // the distance part + ~last orders the partitions above the last one first, then the rest, each
  // by number; the wrap bit and a compare of the parts alone give that order without an adder
  localparam integer HIST = 3;
  reg [PART_W-1:0] hist_part_q[0:HIST-1];
  reg [HIST-1:0] hist_valid_q;
  reg last_pipe_q;
  reg [PART_W-1:0] last_part_q[0:PIPES-1];
  reg [SLOTS-1:0] slot_later;
  reg [SLOTS-1:0] slot_wrap;
  reg [SLOTS-1:0] slot_heavy;
  reg [SLOTS-1:0] port_pick;
  reg [HIST-1:0] slot_seen;
  integer b;
  integer c;
  integer h;
  always @(*) begin
    for (b = 0; b < SLOTS; b = b + 1) begin
      slot_later[b] = (slot_pipe[b] == last_pipe_q);
      slot_wrap[b]  = (slot_part[b] <= last_part_q[slot_pipe[b]]);
      for (h = 0; h < HIST; h = h + 1) begin
        slot_seen[h] = hist_valid_q[h] && (hist_part_q[h] == slot_part[b]);
      end
      slot_heavy[b] = (slot_seen[0] && slot_seen[1]) || (slot_seen[0] && slot_seen[2]) ||
          (slot_seen[1] && slot_seen[2]);
    end
    for (b = 0; b < SLOTS; b = b + 1) begin
      port_pick[b] = port_cand[b];
      for (c = 0; c < SLOTS; c = c + 1) begin
        if (port_cand[c] && ({slot_heavy[c], slot_later[c], slot_wrap[c], slot_part[c]} <
                             {slot_heavy[b], slot_later[b], slot_wrap[b], slot_part[b]})) begin
          port_pick[b] = 1'b0;
        end
      end
    end
  end

  // the retry register is one more candidate of its partition in the turns, so that the retries
  // of a partition come out of that partition's share of the port; within the partition, new
  // lines go ahead of it up to RETRY_EVERY times in a row
  // after a free event every parked line of a partition at its quota retries, and most are
  // refused again, so an even share would hand that partition's turns to those retries
  localparam [1:0] RETRY_EVERY = 2'd3;
  reg [1:0] retry_skip_q;
  wire retry_turn = (retry_skip_q == RETRY_EVERY);

  // the turn of the retry is found for every partition and pipe from flops, because the retry's
  // partition and pipe come late from the address RAM and must only select
  // the retry goes in its partition's turn, won by one of its lines or by its own rank, and a
  // held split that ranks ahead of it stops it as a new line does; in a turn won by a line of its
  // partition for its own pipe, new lines go ahead of it by the count below
  // a turn won by a line for the other pipe is the retry's only once three new lines of its
  // partition have passed it, because a retry in such a turn leaves that pipe's rotation where it
  // was; held splits do not count, so retries beside held splits need their own rank
  reg [PARTS-1:0] part_heavy;
  reg [PIPES*PARTS-1:0] part_behind;
  reg [PARTS-1:0] part_own;
  reg [PIPES*PARTS-1:0] part_first;
  reg [HIST-1:0] part_seen;
  reg [PART_W-1:0] part_num;
  reg [PIPES-1:0] pipe_later;
  reg [PIPES-1:0] part_wrap;
  integer q;
  integer r;
  always @(*) begin
    for (q = 0; q < PARTS; q = q + 1) begin
      part_num = q[PART_W-1:0];
      for (h = 0; h < HIST; h = h + 1) begin
        part_seen[h] = hist_valid_q[h] && (hist_part_q[h] == part_num);
      end
      part_heavy[q] = (part_seen[0] && part_seen[1]) || (part_seen[0] && part_seen[2]) ||
          (part_seen[1] && part_seen[2]);
      part_own[q] = 1'b0;
      for (c = 0; c < SLOTS; c = c + 1) begin
        if (port_new[c] && (slot_part[c] == part_num)) begin
          part_own[q] = 1'b1;
        end
      end
      for (r = 0; r < PIPES; r = r + 1) begin
        pipe_later[r] = (r[0] == last_pipe_q);
        part_wrap[r] = (part_num <= last_part_q[r]);
        part_behind[r*PARTS+q] = 1'b0;
        part_first[r*PARTS+q] = 1'b0;
        for (c = 0; c < SLOTS; c = c + 1) begin
          if (port_pick[c] && (slot_part[c] == part_num) && (slot_pipe[c] == r[0])) begin
            part_first[r*PARTS+q] = 1'b1;
          end
          if (port_cand[c] && (slot_part[c] != part_num) &&
              ({slot_heavy[c], slot_later[c], slot_wrap[c], slot_part[c]} <
               {part_heavy[q], pipe_later[r], part_wrap[r], part_num})) begin
            part_behind[r*PARTS+q] = 1'b1;
          end
        end
      end
    end
  end

  // a line request is taken only toward a pipe whose second offer register is free, so the
  // pipe's ready only steers the registers
  wire offer_new;
  wire rd_accept = offer_new;
  wire retry_can = retry_valid && pipe_room[retry_pipe];
  wire retry_first_other = part_first[{!retry_pipe, retry_part}];
  wire retry_go = retry_can && (part_first[{retry_pipe, retry_part}] ?
      (retry_turn || !part_own[retry_part]) :
      (!part_behind[{retry_pipe, retry_part}] || (retry_first_other && retry_turn)));
  assign retry_fire = retry_go && rd_accept;

  // the late retry decision only stops the take of a granted new line or held split, so it stays
  // out of the split arbitration; an error split has no rank and goes beside a retry
  wire [SLOTS-1:0] split_req = port_pick | (slot_head & slot_err & slot_room);
  wire [SLOTS-1:0] split_grant;
  wire [SLOT_W-1:0] split_idx;
  wire split_fire;
  wire split_take;

  fl_axs_arb #(
      .N(SLOTS)
  ) u_split_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(split_req),
      .advance(split_take),
      .grant(split_grant),
      .grant_idx(split_idx),
      .any(split_fire)
  );

  // line run of every slot, formed beside the arbitration so that the grant only selects
  wire [SLOTS-1:0] run_fits;
  wire [SLOTS*RUN_W-1:0] run_len;
  wire [SLOTS*BEAT_W-1:0] run_left_next;
  wire [SLOTS*PA_W-1:0] run_addr_next;
  wire [SLOTS-1:0] run_pipe_next;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_run
      wire [OFF_W-1:0] off = slot_addr[g][OFF_W-1:0] & ~((6'd1 << slot_size[g]) - 6'd1);
      wire [OFF_W:0] to_end = (7'd64 - {1'b0, off}) >> slot_size[g];
      wire [RUN_W-1:0] total = {1'b0, slot_left[g]} + {{(RUN_W - 1) {1'b0}}, 1'b1};
      wire fits = slot_whole[g] || (total <= {2'd0, to_end});
      wire [RUN_W-1:0] len = fits ? total : {2'd0, to_end};
      wire [LPG_W-1:0] line = slot_addr[g][PAGE_W-1:OFF_W];
      wire [LPG_W-1:0] line_inc = line + {{(LPG_W - 1) {1'b0}}, 1'b1};
      wire [LPG_W-1:0] line_next = (line & ~slot_wmask[g]) | (line_inc & slot_wmask[g]);
      wire [PA_W-1:0] addr_next = {slot_addr[g][PA_W-1:PAGE_W], line_next, {OFF_W{1'b0}}};
      wire [SET_W-1:0] set_next;

      fl_set_hash #(
          .BUILD(BUILD)
      ) u_next_set (
          .line_addr(addr_next[PA_W-1:OFF_W]),
          .set(set_next)
      );

      assign run_fits[g] = fits;
      assign run_len[g*RUN_W+:RUN_W] = len;
      assign run_left_next[g*BEAT_W+:BEAT_W] = slot_left[g] - len[BEAT_W-1:0];
      assign run_addr_next[g*PA_W+:PA_W] = addr_next;
      assign run_pipe_next[g] = set_next[0];
      wire unused_run = ^{set_next[SET_W-1:1], len[BEAT_W]};
    end
  endgenerate

  wire [PA_W-1:0] sel_slot_addr = slot_addr[split_idx];
  wire [LA_W-1:0] sel_addr = sel_slot_addr[PA_W-1:OFF_W];
  wire unused_split = ^{ar_last[PAGE_W-1:0], ar_set[SET_W-1:1], ar_cont[OFF_W-1:0], s_aruser,
      sel_slot_addr[OFF_W-1:0]};
  wire sel_fits = |(split_grant & run_fits);
  reg [RUN_W-1:0] sel_run;
  always @(*) begin
    sel_run = {RUN_W{1'b0}};
    for (b = 0; b < SLOTS; b = b + 1) begin
      if (split_grant[b]) sel_run = sel_run | run_len[b*RUN_W+:RUN_W];
    end
  end


  // flags and partition of the granted slot by its one-hot grant, which arrives before the
  // encoded index
  wire sel_err = |(split_grant & slot_err);
  wire sel_held = |(split_grant & slot_held);
  reg [PART_W-1:0] sel_part;
  always @(*) begin
    sel_part = {PART_W{1'b0}};
    for (b = 0; b < SLOTS; b = b + 1) begin
      if (split_grant[b]) sel_part = sel_part | slot_part[b];
    end
  end

  assign split_take = split_fire && (sel_err || !retry_go);
  wire [SLOTS-1:0] slot_done = split_grant & run_fits & {SLOTS{split_take}};

  // partitions of the last turns, newest first
  // a retry counts as its partition's turn, or its partition would take the port twice in a row
  // whenever the last split was of another partition
  wire sel_pipe = |(split_grant & slot_pipe);
  wire turn_done = split_take || retry_fire;
  wire [PART_W-1:0] turn_part = retry_fire ? retry_part : sel_part;
  wire ranked_done = retry_fire || (split_take && !sel_err);
  wire ranked_pipe = retry_fire ? retry_pipe : sel_pipe;
  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_valid_q <= {HIST{1'b0}};
      for (k = 0; k < HIST; k = k + 1) begin
        hist_part_q[k] <= {PART_W{1'b0}};
      end
    end else if (turn_done) begin
      hist_valid_q   <= {hist_valid_q[HIST-2:0], 1'b1};
      hist_part_q[0] <= turn_part;
      for (k = 1; k < HIST; k = k + 1) begin
        hist_part_q[k] <= hist_part_q[k-1];
      end
    end
  end

  // last pipe and last partition of each pipe
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pipe_q <= 1'b0;
      for (k = 0; k < PIPES; k = k + 1) begin
        last_part_q[k] <= {PART_W{1'b0}};
      end
    end else if (ranked_done) begin
      last_pipe_q <= ranked_pipe;
      last_part_q[ranked_pipe] <= turn_part;
    end
  end

  // only a new line of the retry's own partition taken while the retry could go counts as
  // passing it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_skip_q <= 2'd0;
    end else if (retry_fire) begin
      retry_skip_q <= 2'd0;
    end else if (retry_can && split_take && !sel_err && !sel_held && (sel_part == retry_part)) begin
      retry_skip_q <= retry_skip_q + 2'd1;
    end
  end

  // outputs
  wire split_port = split_fire && !sel_err && !sel_held;

  assign offer_new = retry_go || split_port;
  wire new_pipe = retry_go ? retry_pipe : sel_pipe;
  wire [LA_W-1:0] new_addr = retry_go ? retry_addr : sel_addr;
  wire [PART_W-1:0] new_part = retry_go ? retry_part : sel_part;
  wire [ROB_W-1:0] new_rob = retry_go ? retry_idx : rob_free_idx;

  // an offer register and a second register behind it for each pipe; the second fills only
  // while the first waits for its pipe, so a line for one pipe never waits behind a line for
  // the other
  localparam integer OFFER_W = LA_W + PART_W + ROB_W;
  wire [OFFER_W-1:0] new_word = {new_part, new_rob, new_addr};
  wire [  PIPES-1:0] new_take = {new_pipe, !new_pipe} & {PIPES{rd_accept}};
  wire [  PIPES-1:0] spare_full;
  assign pipe_room = ~spare_full;

  generate
    for (g = 0; g < PIPES; g = g + 1) begin : g_offer
      reg offer_valid_q;
      reg [OFFER_W-1:0] offer_q;
      reg spare_valid_q;
      reg [OFFER_W-1:0] spare_q;
      wire take = new_take[g];
      wire move = !offer_valid_q || tag_rd_ready[g];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          offer_valid_q <= 1'b0;
          offer_q <= {OFFER_W{1'b0}};
          spare_valid_q <= 1'b0;
          spare_q <= {OFFER_W{1'b0}};
        end else begin
          if (take) begin
            spare_q <= new_word;
          end
          if (move) begin
            offer_valid_q <= spare_valid_q || take;
            offer_q <= spare_valid_q ? spare_q : new_word;
            spare_valid_q <= 1'b0;
          end else begin
            spare_valid_q <= spare_valid_q || take;
          end
        end
      end

      assign spare_full[g] = spare_valid_q;
      assign axs_rd_valid[g] = offer_valid_q;
      assign axs_rd_addr[g*LA_W+:LA_W] = offer_q[LA_W-1:0];
      assign axs_rd_rob[g*ROB_W+:ROB_W] = offer_q[LA_W+:ROB_W];
      assign axs_rd_part[g*PART_W+:PART_W] = offer_q[LA_W+ROB_W+:PART_W];
    end
  endgenerate

  assign alloc_fire = split_take;
  assign alloc_id = slot_id[split_idx];
  assign alloc_slot = split_grant;
  assign slot_load = free_pick & {SLOTS{ar_fire}};
  assign alloc_beats = sel_run[BEAT_W-1:0] - {{(BEAT_W - 1) {1'b0}}, 1'b1};
  assign alloc_last = sel_fits;
  assign alloc_resp = slot_resp[split_idx];
  assign alloc_addr = sel_addr;
  assign alloc_part = sel_part;
  assign alloc_pipe = sel_pipe;
  assign alloc_held = sel_held && !sel_err;

  // whether the partition of each slot holds its READS entries, registered per slot from the
  // slot's next partition so that no partition lookup stands in the split arbitration; the
  // allocation of this cycle, which comes late, only selects between two looked-up bits
  reg [SLOTS*PART_W-1:0] slot_part_next;
  reg [SLOTS-1:0] slot_full_next;
  integer f;
  always @(*) begin
    for (f = 0; f < SLOTS; f = f + 1) begin
      slot_part_next[f*PART_W+:PART_W] = (ar_fire && free_pick[f]) ? s_aruser[PART_W-1:0] : slot_part[f];
      slot_full_next[f] = (alloc_fire && (alloc_part == slot_part_next[f*PART_W+:PART_W])) ?
          rob_full_grown[slot_part_next[f*PART_W+:PART_W]] : rob_full_kept[slot_part_next[f*PART_W+:PART_W]];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_full_q <= {SLOTS{1'b0}};
    end else begin
      slot_full_q <= slot_full_next;
    end
  end

  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_slot_id
      assign slot_ids[g*AXI_ID_W+:AXI_ID_W] = slot_id[g];
    end
  endgenerate

  // slot state
  integer s;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid <= {SLOTS{1'b0}};
      slot_pipe  <= {SLOTS{1'b0}};
      slot_whole <= {SLOTS{1'b0}};
      for (s = 0; s < SLOTS; s = s + 1) begin
        slot_id[s] <= {AXI_ID_W{1'b0}};
        slot_addr[s] <= {PA_W{1'b0}};
        slot_left[s] <= {BEAT_W{1'b0}};
        slot_size[s] <= 3'd0;
        slot_wmask[s] <= {LPG_W{1'b0}};
        slot_resp[s] <= RESP_OKAY;
        slot_part[s] <= {PART_W{1'b0}};
        slot_wait[s] <= {SLOTS{1'b0}};
      end
    end else begin
      for (s = 0; s < SLOTS; s = s + 1) begin
        slot_wait[s] <= slot_wait[s] & ~slot_done;
        if (split_take && split_grant[s]) begin
          if (run_fits[s]) begin
            slot_valid[s] <= 1'b0;
          end else begin
            slot_addr[s] <= run_addr_next[s*PA_W+:PA_W];
            slot_left[s] <= run_left_next[s*BEAT_W+:BEAT_W];
            slot_pipe[s] <= run_pipe_next[s];
          end
        end
        if (ar_fire && free_pick[s]) begin
          slot_valid[s] <= 1'b1;
          slot_pipe[s] <= ar_set[0];
          slot_whole[s] <= (ar_resp != RESP_OKAY) || ar_small_wrap;
          slot_id[s] <= s_arid;
          slot_addr[s] <= s_araddr;
          slot_left[s] <= s_arlen;
          slot_size[s] <= s_arsize;
          slot_wmask[s] <= ar_wmask;
          slot_resp[s] <= ar_resp;
          slot_part[s] <= s_aruser[PART_W-1:0];
          for (i = 0; i < SLOTS; i = i + 1) begin
            slot_wait[s][i] <= slot_valid[i] && !slot_done[i] && (slot_id[i] == s_arid);
          end
        end
      end
    end
  end

endmodule
