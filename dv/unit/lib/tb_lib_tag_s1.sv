module tb_lib_tag_s1 #(
    parameter integer BUILD  = 1,
    parameter integer CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  `include "fl_params.vh"
  `include "fl_defs.vh"
  `include "fl_tag_req.vh"

  localparam int POOL = 8;
  localparam int WAIT_LIMIT = 32;

  logic                         rst_n;

  // sources
  logic                         axs_rd_valid;
  logic [             LA_W-1:0] axs_rd_addr;
  logic [           PART_W-1:0] axs_rd_part;
  logic [            ROB_W-1:0] axs_rd_rob;
  logic                         axs_wr_valid;
  logic [             LA_W-1:0] axs_wr_addr;
  logic [           PART_W-1:0] axs_wr_part;
  logic [            WDB_W-1:0] axs_wr_wdb;
  logic                         axs_wr_full;
  logic                         msh_fupd_valid;
  logic [            SET_W-1:0] msh_fupd_set;
  logic [            WAY_W-1:0] msh_fupd_way;
  logic [             LA_W-1:0] msh_fupd_addr;
  logic                         mnt_req_valid;
  logic [            MOP_W-1:0] mnt_req_op;
  logic [             LA_W-1:0] mnt_req_addr;
  logic [            SET_W-1:0] mnt_req_set;
  logic [            WAY_W-1:0] mnt_req_way;
  logic [           PART_W-1:0] mnt_req_part;
  logic                         mnt_req_part_only;
  logic                         pfe_prb_valid;
  logic [             LA_W-1:0] pfe_prb_addr;
  logic [           PART_W-1:0] pfe_prb_part;

  // pipe state
  logic                         init_busy;
  logic                         init_done;
  logic                         skid_valid;
  logic [            REQ_W-1:0] skid_req;
  logic [                  3:0] stage_valid;
  logic [            REQ_W-1:0] stage_req         [4];
  logic                         park_valid;
  logic [            REQ_W-1:0] park_req;
  logic [                  1:0] twb_valid;
  logic [          2*SET_W-1:0] twb_set;
  logic [                  1:0] twb_force;
  logic [      2*DRD_SLOTS-1:0] drd_valid;
  logic [2*DRD_SLOTS*SET_W-1:0] drd_set;

  // outputs
  logic                         tag_rd_ready;
  logic                         tag_wr_ready;
  logic                         tag_fupd_ready;
  logic                         tag_mreq_ready;
  logic                         tag_prb_ready;
  logic                         tag_fupd_wait;
  logic [             SRCS-1:0] tag_grant_s1;
  logic [            REQ_W-1:0] tag_req_s1;

  fl_tag_s1 #(
      .BUILD(BUILD)
  ) u_s1 (
      .clk(clk),
      .rst_n(rst_n),
      .axs_rd_valid(axs_rd_valid),
      .axs_rd_addr(axs_rd_addr),
      .axs_rd_part(axs_rd_part),
      .axs_rd_rob(axs_rd_rob),
      .axs_wr_valid(axs_wr_valid),
      .axs_wr_addr(axs_wr_addr),
      .axs_wr_part(axs_wr_part),
      .axs_wr_wdb(axs_wr_wdb),
      .axs_wr_full(axs_wr_full),
      .msh_fupd_valid(msh_fupd_valid),
      .msh_fupd_set(msh_fupd_set),
      .msh_fupd_way(msh_fupd_way),
      .msh_fupd_addr(msh_fupd_addr),
      .mnt_req_valid(mnt_req_valid),
      .mnt_req_op(mnt_req_op),
      .mnt_req_addr(mnt_req_addr),
      .mnt_req_set(mnt_req_set),
      .mnt_req_way(mnt_req_way),
      .mnt_req_part(mnt_req_part),
      .mnt_req_part_only(mnt_req_part_only),
      .pfe_prb_valid(pfe_prb_valid),
      .pfe_prb_addr(pfe_prb_addr),
      .pfe_prb_part(pfe_prb_part),
      .tag_init_busy_q(init_busy),
      .tag_init_done_q(init_done),
      .tag_skid_valid_q(skid_valid),
      .tag_skid_req_q(skid_req),
      .tag_valid_s2(stage_valid[0]),
      .tag_req_s2(stage_req[0]),
      .tag_valid_s3(stage_valid[1]),
      .tag_req_s3(stage_req[1]),
      .tag_valid_s4(stage_valid[2]),
      .tag_req_s4(stage_req[2]),
      .tag_park_valid_q(park_valid),
      .tag_park_req_q(park_req),
      .tag_valid_s5(stage_valid[3]),
      .tag_req_s5(stage_req[3]),
      .tag_twb_entry_valid(twb_valid),
      .tag_twb_entry_set(twb_set),
      .tag_twb_force(twb_force),
      .tag_drd_wait_valid(drd_valid),
      .tag_drd_wait_set(drd_set),
      .tag_rd_ready(tag_rd_ready),
      .tag_wr_ready(tag_wr_ready),
      .tag_fupd_ready(tag_fupd_ready),
      .tag_mreq_ready(tag_mreq_ready),
      .tag_prb_ready(tag_prb_ready),
      .tag_fupd_wait(tag_fupd_wait),
      .tag_grant_s1(tag_grant_s1),
      .tag_req_s1(tag_req_s1)
  );

  // reference model

  function automatic logic [SET_W-1:0] ref_set(logic [LA_W-1:0] a);
    logic [SET_W-1:0] s = '0;
    for (int i = 0; i < LA_W; i++) s[i%SET_W] ^= a[i];
    return s;
  endfunction

  // one request of any source, as stage 1 must hand it to stage 2 (scrub way aside)
  typedef struct {
    logic [REQ_W-1:0] req;
    logic [SET_W-1:0] set;
    bit               scrub;
    int               serial;
  } item_t;

  item_t queue[SRCS][$];
  item_t offer[SRCS];
  logic [SRCS-1:0] offer_valid;
  int wait_count[SRCS];
  bit last_wr;
  logic [PART_W-1:0] last_rd_part;
  logic [WAY_W-1:0] scrub_way;
  int serial;

  logic [LA_W-1:0] pool_addr[POOL];
  logic [SET_W-1:0] pool_set[POOL];

  function automatic logic [LA_W-1:0] rand_addr();
    logic [LA_W-1:0] a;
    if ($urandom_range(3) != 0) return pool_addr[$urandom_range(POOL-1)];
    for (int i = 0; i < LA_W; i += 32) a[i+:32] = $urandom();
    return a;
  endfunction

  function automatic logic [SET_W-1:0] rand_set();
    if ($urandom_range(3) != 0) return pool_set[$urandom_range(POOL-1)];
    return SET_W'($urandom());
  endfunction

  function automatic item_t new_item(int src);
    item_t it;
    logic [LA_W-1:0] a = rand_addr();
    logic [PART_W-1:0] part = PART_W'($urandom());
    it.req = '0;
    it.scrub = 0;
    it.serial = serial++;
    case (src)
      SRC_RD: begin
        it.set = ref_set(a);
        it.req[R_SRC+:MSRC_W] = MSRC_READ;
        it.req[R_ADDR+:LA_W] = a;
        it.req[R_SET+:SET_W] = it.set;
        it.req[R_PART+:PART_W] = part;
        it.req[R_ROB+:ROB_W] = ROB_W'($urandom());
      end
      SRC_WR: begin
        it.set = ref_set(a);
        it.req[R_SRC+:MSRC_W] = MSRC_WRITE;
        it.req[R_ADDR+:LA_W] = a;
        it.req[R_SET+:SET_W] = it.set;
        it.req[R_PART+:PART_W] = part;
        it.req[R_WDB+:WDB_W] = WDB_W'($urandom());
        it.req[R_WFULL] = 1'($urandom());
      end
      SRC_FUPD: begin
        it.set = rand_set();
        it.req[R_SRC+:MSRC_W] = MSRC_FILLUPD;
        it.req[R_ADDR+:LA_W] = a;
        it.req[R_SET+:SET_W] = it.set;
        it.req[R_MWAY+:WAY_W] = WAY_W'($urandom());
      end
      SRC_MNT: begin
        logic [MOP_W-1:0] op = MOP_W'($urandom_range(7));
        logic [SET_W-1:0] set = rand_set();
        if ($urandom_range(3) == 0) set[SET_W-1:1] = '1;
        it.scrub = (op == MOP_SCRUB_SET);
        it.set = (op <= MOP_CINV_ADDR) ? ref_set(a) : set;
        it.req[R_SRC+:MSRC_W] = MSRC_MAINT;
        it.req[R_ADDR+:LA_W] = a;
        it.req[R_SET+:SET_W] = set;
        it.req[R_PART+:PART_W] = part;
        it.req[R_MOP+:MOP_W] = op;
        it.req[R_MWAY+:WAY_W] = WAY_W'($urandom());
        it.req[R_MPART+:PART_W] = part;
        it.req[R_MONLY] = 1'($urandom());
      end
      default: begin
        it.set = ref_set(a);
        it.req[R_SRC+:MSRC_W] = MSRC_PREFETCH;
        it.req[R_ADDR+:LA_W] = a;
        it.req[R_SET+:SET_W] = it.set;
        it.req[R_PART+:PART_W] = part;
      end
    endcase
    return it;
  endfunction

  // drive the offer of each source from its item; mnt_req_set carries the set operand, the
  // record the hashed set of an address operation
  task automatic drive_offers();
    axs_rd_valid = offer_valid[SRC_RD];
    axs_rd_addr = offer[SRC_RD].req[R_ADDR+:LA_W];
    axs_rd_part = offer[SRC_RD].req[R_PART+:PART_W];
    axs_rd_rob = offer[SRC_RD].req[R_ROB+:ROB_W];
    axs_wr_valid = offer_valid[SRC_WR];
    axs_wr_addr = offer[SRC_WR].req[R_ADDR+:LA_W];
    axs_wr_part = offer[SRC_WR].req[R_PART+:PART_W];
    axs_wr_wdb = offer[SRC_WR].req[R_WDB+:WDB_W];
    axs_wr_full = offer[SRC_WR].req[R_WFULL];
    msh_fupd_valid = offer_valid[SRC_FUPD];
    msh_fupd_set = offer[SRC_FUPD].req[R_SET+:SET_W];
    msh_fupd_way = offer[SRC_FUPD].req[R_MWAY+:WAY_W];
    msh_fupd_addr = offer[SRC_FUPD].req[R_ADDR+:LA_W];
    mnt_req_valid = offer_valid[SRC_MNT];
    mnt_req_op = offer[SRC_MNT].req[R_MOP+:MOP_W];
    mnt_req_addr = offer[SRC_MNT].req[R_ADDR+:LA_W];
    mnt_req_set = offer[SRC_MNT].req[R_SET+:SET_W];
    mnt_req_way = offer[SRC_MNT].req[R_MWAY+:WAY_W];
    mnt_req_part = offer[SRC_MNT].req[R_PART+:PART_W];
    mnt_req_part_only = offer[SRC_MNT].req[R_MONLY];
    pfe_prb_valid = offer_valid[SRC_PRB];
    pfe_prb_addr = offer[SRC_PRB].req[R_ADDR+:LA_W];
    pfe_prb_part = offer[SRC_PRB].req[R_PART+:PART_W];
  endtask

  function automatic logic [REQ_W-1:0] stage_record(logic [SET_W-1:0] set);
    logic [REQ_W-1:0] r;
    for (int i = 0; i < REQ_W; i += 32) r[i+:32] = $urandom();
    r[R_SET+:SET_W] = set;
    return r;
  endfunction

  function automatic bit set_busy(logic [SET_W-1:0] set);
    bit busy = 0;
    if (skid_valid && skid_req[R_SET+:SET_W] == set) busy = 1;
    for (int i = 0; i < 4; i++) if (stage_valid[i] && stage_req[i][R_SET+:SET_W] == set) busy = 1;
    if (park_valid && park_req[R_SET+:SET_W] == set) busy = 1;
    return busy;
  endfunction

  function automatic bit set_in_drd(logic [SET_W-1:0] set);
    bit hit = 0;
    for (int i = 0; i < 2 * DRD_SLOTS; i++)
    if (drd_valid[i] && drd_set[i*SET_W+:SET_W] == set) hit = 1;
    return hit;
  endfunction

  function automatic bit set_in_twb(logic [SET_W-1:0] set);
    return (twb_valid[0] && twb_set[0+:SET_W] == set) || (twb_valid[1] && twb_set[SET_W+:SET_W] == set);
  endfunction

  function automatic logic [SRCS-1:0] ready_map();
    logic [SRCS-1:0] r;
    for (int s = 0; s < SRCS; s++) r[s] = (queue[s].size() != 2);
    return r;
  endfunction

  task automatic fail(input string what);
    errors++;
    if (errors <= 10) $error("tag s1: %s", what);
  endtask

  // rates in percent, changed every phase
  int offer_rate[SRCS];
  int busy_rate;
  int twb_rate;
  int skid_rate;
  int phase_left;

  int grants[SRCS];
  int taken[SRCS];
  int chances;
  int passed;
  int urgent_grants;
  int rd_passes;
  int stored_fupd_blocks;
  int full_rate_phase_grants;
  int full_rate_phase_cycles;
  bit full_rate_phase;

  initial begin
    done = 0;
    errors = 0;
    serial = 0;
    last_wr = 0;
    last_rd_part = '0;
    scrub_way = '0;
    chances = 0;
    passed = 0;
    urgent_grants = 0;
    rd_passes = 0;
    stored_fupd_blocks = 0;
    full_rate_phase_grants = 0;
    full_rate_phase_cycles = 0;
    phase_left = 0;
    for (int i = 0; i < POOL; i++) begin
      for (int b = 0; b < LA_W; b += 32) pool_addr[i][b+:32] = $urandom();
      pool_set[i] = ref_set(pool_addr[i]);
    end
    for (int s = 0; s < SRCS; s++) begin
      wait_count[s] = 0;
      grants[s] = 0;
      taken[s] = 0;
      offer_valid[s] = 0;
      offer[s] = new_item(s);
    end
    drive_offers();
    init_busy = 1;
    init_done = 0;
    skid_valid = 0;
    skid_req = '0;
    stage_valid = '0;
    park_valid = 0;
    park_req = '0;
    for (int i = 0; i < 4; i++) stage_req[i] = '0;
    twb_valid = '0;
    twb_set = '0;
    twb_force = '0;
    drd_valid = '0;
    drd_set = '0;
    rst_n = 0;
    repeat (2) @(negedge clk);
    rst_n = 1;

    for (int n = 0; n < CYCLES; n++) begin
      logic [SRCS-1:0] head_valid;
      item_t head[SRCS];
      logic [SRCS-1:0] blocked;
      logic [SRCS-1:0] ready;
      logic [SRCS-1:0] urgent;
      logic [SRCS-1:0] expect_grant;
      logic [REQ_W-1:0] expect_req;
      logic [SRCS-1:0] port_ready;
      bit enable;
      bit [1:0] bubble_bank;
      item_t rd_cand[$];
      bit rd_oldest[$];
      bit rd_go[$];
      int rd_pick;

      @(negedge clk);

      // phases: the first streams reads and writes into an idle pipe, later ones vary the load
      if (phase_left == 0) begin
        phase_left = $urandom_range(50, 400);
        full_rate_phase = (n == 0) || ($urandom_range(5) == 0);
        for (int s = 0; s < SRCS; s++) begin
          offer_rate[s] = full_rate_phase ? ((s <= SRC_WR) ? 100 : 0) : 10 * $urandom_range(10);
        end
        busy_rate = full_rate_phase ? 0 : $urandom_range(60);
        twb_rate  = full_rate_phase ? 0 : $urandom_range(20);
        skid_rate = full_rate_phase ? 0 : $urandom_range(15);
      end
      phase_left--;

      // pipe state; initialization ends after a few hundred cycles
      init_done  = (n > 200);
      init_busy  = (n < 150);
      skid_valid = ($urandom_range(99) < skid_rate);
      skid_req   = stage_record(rand_set());
      for (int i = 0; i < 4; i++) begin
        stage_valid[i] = ($urandom_range(99) < busy_rate);
        stage_req[i]   = stage_record(rand_set());
      end
      park_valid = ($urandom_range(99) < busy_rate / 2);
      park_req = stage_record(rand_set());
      twb_valid[0] = ($urandom_range(99) < twb_rate);
      twb_valid[1] = ($urandom_range(99) < twb_rate);
      twb_set = {rand_set(), rand_set()};
      twb_force = {$urandom_range(99) < twb_rate / 4, $urandom_range(99) < twb_rate / 4};
      for (int i = 0; i < 2 * DRD_SLOTS; i++) begin
        drd_valid[i] = ($urandom_range(99) < busy_rate / 2);
        drd_set[i*SET_W+:SET_W] = rand_set();
      end

      // offers: a source may withdraw or change an offer that was not taken
      for (int s = 0; s < SRCS; s++) begin
        if (!offer_valid[s] && $urandom_range(3) == 0) offer[s] = new_item(s);
        offer_valid[s] = ($urandom_range(99) < offer_rate[s]);
      end
      drive_offers();
      #1;

      // expected heads and grant; the reads stored and the offer, if it can be taken, are all
      // candidates, and a read is a head while no older read of its partition waits
      for (int s = 0; s < SRCS; s++) begin
        head_valid[s] = (queue[s].size() != 0) || offer_valid[s];
        head[s] = (queue[s].size() != 0) ? queue[s][0] : offer[s];
      end
      rd_cand = queue[SRC_RD];
      if (offer_valid[SRC_RD] && queue[SRC_RD].size() != 2) rd_cand.push_back(offer[SRC_RD]);
      rd_oldest = {};
      foreach (rd_cand[i]) begin
        automatic bit first = 1;
        for (int j = 0; j < i; j++)
        if (rd_cand[j].req[R_PART+:PART_W] == rd_cand[i].req[R_PART+:PART_W]) first = 0;
        rd_oldest.push_back(first);
      end
      // a tag write that is forced or holds up a head other than a probe keeps stage 2 off its
      // tag bank for a cycle
      bubble_bank = '0;
      for (int e = 0; e < 2; e++) begin
        bit want = twb_valid[e] && twb_force[e];
        for (int s = SRC_WR; s < SRCS; s++)
          if (s != SRC_PRB && head_valid[s] && head[s].set == twb_set[e*SET_W+:SET_W]) want = 1;
        foreach (rd_cand[i]) if (rd_oldest[i] && rd_cand[i].set == twb_set[e*SET_W+:SET_W]) want = 1;
        if (twb_valid[e] && want) bubble_bank[twb_set[e*SET_W+1]] = 1;
      end
      enable = init_done && !init_busy && !skid_valid;
      // the read pick: the oldest read that can go of a partition other than the last one
      // granted, else the oldest read that can go
      rd_go = {};
      rd_pick = -1;
      foreach (rd_cand[i])
      rd_go.push_back(rd_oldest[i] && !(set_busy(rd_cand[i].set) || set_in_twb(rd_cand[i].set) ||
                                        set_in_drd(rd_cand[i].set) || bubble_bank[rd_cand[i].set[1]]));
      foreach (rd_cand[i])
      if (rd_pick < 0 && rd_go[i] && rd_cand[i].req[R_PART+:PART_W] != last_rd_part) rd_pick = i;
      foreach (rd_cand[i]) if (rd_pick < 0 && rd_go[i]) rd_pick = i;
      if (rd_pick >= 0) head[SRC_RD] = rd_cand[rd_pick];
      for (int s = 0; s < SRCS; s++) begin
        if (s == SRC_RD) blocked[s] = (rd_pick < 0) || queue[SRC_FUPD].size() != 0;
        else
          blocked[s] = set_busy(head[s].set) || set_in_twb(head[s].set) || set_in_drd(head[s].set) ||
              bubble_bank[head[s].set[1]] || (s != SRC_FUPD && queue[SRC_FUPD].size() != 0);
        ready[s] = head_valid[s] && !blocked[s] && enable;
        urgent[s] = ready[s] && (wait_count[s] >= WAIT_LIMIT);
      end
      if (enable && queue[SRC_FUPD].size() != 0 && |(head_valid & ~(1 << SRC_FUPD)))
        stored_fupd_blocks++;
      expect_grant = '0;
      if (|urgent) begin
        for (int s = SRCS - 1; s >= 0; s--) if (urgent[s]) expect_grant = SRCS'(1) << s;
      end else if (ready[SRC_RD] && (!ready[SRC_WR] || last_wr)) expect_grant[SRC_RD] = 1;
      else if (ready[SRC_WR]) expect_grant[SRC_WR] = 1;
      else if (ready[SRC_FUPD]) expect_grant[SRC_FUPD] = 1;
      else if (ready[SRC_MNT]) expect_grant[SRC_MNT] = 1;
      else if (ready[SRC_PRB]) expect_grant[SRC_PRB] = 1;
      expect_req = '0;
      for (int s = 0; s < SRCS; s++) begin
        if (expect_grant[s]) begin
          expect_req = head[s].req;
          if (s == SRC_MNT) begin
            expect_req[R_SET+:SET_W] = head[s].set;
            if (head[s].scrub) expect_req[R_MWAY+:WAY_W] = scrub_way;
          end
        end
      end

      // checks
      port_ready = {tag_prb_ready, tag_mreq_ready, tag_fupd_ready, tag_wr_ready, tag_rd_ready};
      if (port_ready !== ready_map())
        fail($sformatf("readies %b, expected %b from the stored counts", port_ready, ready_map()));
      if (tag_grant_s1 !== expect_grant)
        fail($sformatf(
             "cycle %0d: grant %b, expected %b (heads %b, blocked %b, enable %b)",
             n,
             tag_grant_s1,
             expect_grant,
             head_valid,
             blocked,
             enable
             ));
      else if (tag_req_s1 !== expect_req)
        fail($sformatf("cycle %0d: record %h, expected %h", n, tag_req_s1, expect_req));
      // stage 5 gives way only to an update held in the buffer
      if (tag_fupd_wait !== (queue[SRC_FUPD].size() != 0))
        fail($sformatf("fill-side update wait %b, expected %b", tag_fupd_wait, queue[SRC_FUPD].size() != 0));

      @(posedge clk);

      // model update: take offers, then pop the granted head
      if (full_rate_phase && init_done && !init_busy) begin
        full_rate_phase_cycles++;
        if (|expect_grant) full_rate_phase_grants++;
      end
      for (int s = 0; s < SRCS; s++) begin
        if (offer_valid[s] && queue[s].size() != 2) begin
          chances++;
          if (port_ready[s]) begin
            if (queue[s].size() == 0 && expect_grant[s]) passed++;
            queue[s].push_back(offer[s]);
            taken[s]++;
            offer[s] = new_item(s);
          end
        end
        if (expect_grant[s]) begin
          if (urgent[s]) urgent_grants++;
          if (expect_grant[s] && head[s].scrub && (&head[s].set[SET_W-1:1])) scrub_way++;
          if (s == SRC_RD) begin
            if (rd_pick != 0) rd_passes++;
            queue[s].delete(rd_pick);
            last_rd_part = head[s].req[R_PART+:PART_W];
          end else begin
            void'(queue[s].pop_front());
          end
          grants[s]++;
        end
        if (expect_grant[s] || !head_valid[s]) wait_count[s] = 0;
        else if (wait_count[s] != WAIT_LIMIT) wait_count[s]++;
      end
      if (expect_grant[SRC_RD]) last_wr = 0;
      else if (expect_grant[SRC_WR]) last_wr = 1;
    end

    // drain with an idle pipe
    @(negedge clk);
    for (int s = 0; s < SRCS; s++) offer_valid[s] = 0;
    drive_offers();
    skid_valid  = 0;
    stage_valid = '0;
    park_valid  = 0;
    twb_valid   = '0;
    twb_force   = 0;
    drd_valid   = '0;
    repeat (30) begin
      @(posedge clk);
      for (int s = 0; s < SRCS; s++) begin
        if (tag_grant_s1[s]) begin
          automatic int at = -1;
          foreach (queue[s][i])
          if (at < 0 && tag_req_s1[R_ADDR+:LA_W] === queue[s][i].req[R_ADDR+:LA_W] &&
              tag_req_s1[R_PART+:PART_W] === queue[s][i].req[R_PART+:PART_W])
            at = i;
          if (queue[s].size() == 0) fail($sformatf("source %0d granted with nothing buffered", s));
          else if (at < 0 || (s != SRC_RD && at != 0))
            fail($sformatf("source %0d drained out of order", s));
          else begin
            for (int j = 0; j < at; j++)
            if (queue[s][j].req[R_PART+:PART_W] == queue[s][at].req[R_PART+:PART_W])
              fail("read drained ahead of an older read of its partition");
            queue[s].delete(at);
          end
          grants[s]++;
        end
      end
      @(negedge clk);
    end
    for (int s = 0; s < SRCS; s++) begin
      if (queue[s].size() != 0)
        fail($sformatf("source %0d: %0d requests never granted", s, queue[s].size()));
      if (taken[s] != grants[s])
        fail($sformatf("source %0d: %0d taken, %0d granted", s, taken[s], grants[s]));
    end
    if (full_rate_phase_grants != full_rate_phase_cycles)
      fail($sformatf(
           "%0d grants in %0d cycles of reads and writes into an idle pipe",
           full_rate_phase_grants,
           full_rate_phase_cycles
           ));
    if (passed == 0 || urgent_grants == 0 || stored_fupd_blocks == 0 || grants[SRC_PRB] == 0 || rd_passes == 0)
      fail($sformatf(
           "too few cases: %0d passed, %0d urgent, %0d fupd blocks, %0d probes, %0d reads past an older read",
           passed,
           urgent_grants,
           stored_fupd_blocks,
           grants[SRC_PRB],
           rd_passes
           ));

    if (chances != taken[0] + taken[1] + taken[2] + taken[3] + taken[4])
      fail($sformatf("%0d offers taken in %0d cycles that could take one", taken.sum(), chances));
    $display(
        "tag s1: grants %0d %0d %0d %0d %0d, %0d passed through, %0d reads past an older read, %0d urgent, %0d full-rate cycles, %0d errors",
        grants[0], grants[1], grants[2], grants[3], grants[4], passed, rd_passes, urgent_grants,
        full_rate_phase_cycles, errors);
    done = 1;
  end

endmodule
