`timescale 1ns / 1ps
module tb_axs;
  localparam integer BUILD = 0;
  `include "fl_params.vh"
  `include "fl_defs.vh"

  localparam int WATCHDOG = 400000;
  localparam int IDS = 6;

  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic rst_n = 1'b0;
  logic mnt_ready = 1'b0;

  // axi
  logic s_awvalid = 0, s_awready, s_awlock = 0;
  logic [AXI_ID_W-1:0] s_awid = 0;
  logic [PA_W-1:0] s_awaddr = 0;
  logic [7:0] s_awlen = 0;
  logic [2:0] s_awsize = 0;
  logic [1:0] s_awburst = 0;
  logic [AXI_USER_W-1:0] s_awuser = 0;
  logic s_wvalid = 0, s_wready, s_wlast = 0;
  logic [DATA_W-1:0] s_wdata = 0;
  logic [STRB_W-1:0] s_wstrb = 0;
  logic s_bvalid, s_bready = 0;
  logic [AXI_ID_W-1:0] s_bid;
  logic [1:0] s_bresp;
  logic s_arvalid = 0, s_arready, s_arlock = 0;
  logic [AXI_ID_W-1:0] s_arid = 0;
  logic [PA_W-1:0] s_araddr = 0;
  logic [7:0] s_arlen = 0;
  logic [2:0] s_arsize = 0;
  logic [1:0] s_arburst = 0;
  logic [AXI_USER_W-1:0] s_aruser = 0;
  logic s_rvalid, s_rready = 0, s_rlast;
  logic [AXI_ID_W-1:0] s_rid;
  logic [DATA_W-1:0] s_rdata;
  logic [1:0] s_rresp;

  // pipes
  logic [PIPES-1:0] axs_rd_valid, tag_rd_ready = 0;
  logic [PIPES*LA_W-1:0] axs_rd_addr;
  logic [PIPES*PART_W-1:0] axs_rd_part;
  logic [PIPES*ROB_W-1:0] axs_rd_rob;
  logic [PIPES-1:0] axs_wr_valid, tag_wr_ready = 0;
  logic [LA_W-1:0] axs_wr_addr;
  logic [PART_W-1:0] axs_wr_part;
  logic [WDB_W-1:0] axs_wr_wdb;
  logic axs_wr_full;
  logic [PIPES-1:0] tag_wdb_rd_en = 0;
  logic [PIPES*WDB_W-1:0] tag_wdb_rd_idx = 0;
  logic [PIPES*DATA_W-1:0] axs_wdb_rd_data;
  logic [PIPES*STRB_W-1:0] axs_wdb_rd_strb;
  logic [PIPES-1:0] tag_rans_valid = 0;
  logic [PIPES*ROB_W-1:0] tag_rans_rob = 0;
  logic [PIPES*2-1:0] tag_rans_kind = 0;
  logic [PIPES*2-1:0] tag_rans_resp = 0;
  logic [PIPES*WAKE_W-1:0] tag_rans_wake = 0;
  logic [PIPES-1:0] tag_rans_now = 0;
  logic [PIPES-1:0] tag_rans_quota = 0;
  logic [PIPES-1:0] tag_wans_valid = 0;
  logic [PIPES*WDB_W-1:0] tag_wans_wdb = 0;
  logic [PIPES*2-1:0] tag_wans_kind = 0;
  logic [PIPES*2-1:0] tag_wans_resp = 0;
  logic [PIPES*WAKE_W-1:0] tag_wans_wake = 0;
  logic [PIPES-1:0] tag_wans_now = 0;
  logic [PIPES-1:0] tag_wans_quota = 0;
  logic dat_rret_valid = 0, axs_dret_ready;
  logic [ROB_W-1:0] dat_rret_rob = 0;
  logic [DATA_W-1:0] dat_rret_data = 0;
  logic [1:0] dat_rret_resp = 0;
  logic msh_rret_valid = 0, axs_mret_ready;
  logic [ROB_W-1:0] msh_rret_rob = 0;
  logic [DATA_W-1:0] msh_rret_data = 0;
  logic [1:0] msh_rret_resp = 0;
  logic msh_wdone_valid = 0;
  logic [WDB_W-1:0] msh_wdone_wdb = 0;
  logic [1:0] msh_wdone_resp = 0;
  logic msh_free_evt = 0, wbb_free_evt = 0;
  logic [PARTS-1:0] msh_wake_part = 0;
  logic [PARTS-1:0] axs_quota_wait;
  logic [PARTS-1:0] axs_mshr_wait;
  logic [PARTS*REG_W-1:0] csr_part_entries = {PARTS{32'(ROBS) | (32'(WDBS) << 16)}};
  logic axs_misroute_evt;

  fl_axs #(
      .BUILD(BUILD),
      .SLICE(0)
  ) dut (
      .*
  );

  // reference helpers
  function automatic bit [SET_W-1:0] set_of(bit [LA_W-1:0] la);
    bit [SET_W-1:0] acc = '0;
    for (int i = 0; i < LA_W; i += SET_W)
    for (int b = 0; b < SET_W; b++) if (i + b < LA_W) acc[b] ^= la[i+b];
    return acc;
  endfunction

  function automatic bit [SLICE_W-1:0] slice_of(bit [PA_W-1:0] pa);
    bit [SLICE_W-1:0] acc = '0;
    for (int i = PAGE_W; i < PA_W; i += SLICE_W)
    for (int b = 0; b < SLICE_W; b++) if (i + b < PA_W) acc[b] ^= pa[i+b];
    return acc;
  endfunction

  function automatic bit [DATA_W-1:0] line_init(bit [LA_W-1:0] la);
    bit [DATA_W-1:0] d;
    bit [31:0] x = la[31:0] ^ {22'd0, la[LA_W-1:32]} ^ 32'h9e3779b9;
    for (int w = 0; w < 16; w++) begin
      x = x ^ (x << 13);
      x = x ^ (x >> 17);
      x = x ^ (x << 5);
      d[w*32+:32] = x;
    end
    return d;
  endfunction

  bit [DATA_W-1:0] mem[bit [LA_W-1:0]];
  function automatic bit [DATA_W-1:0] mem_rd(bit [LA_W-1:0] la);
    return mem.exists(la) ? mem[la] : line_init(la);
  endfunction

  // a page that maps to this slice (or not)
  function automatic bit [PA_W-1:0] page_addr(bit [PA_W-PAGE_W-1:0] pn, bit routed);
    bit [PA_W-1:0] pa = {pn, 12'd0};
    bit [SLICE_W-1:0] s = slice_of(pa);
    pa[PAGE_W+:SLICE_W] ^= s;
    if (!routed) pa[PAGE_W] ^= 1'b1;
    return pa;
  endfunction

  // error lines: answered error by the pipe, or by a failed fill
  bit err_mode = 0;
  function automatic bit err_ans(bit [LA_W-1:0] la);
    return err_mode && (la % 29 == 3);
  endfunction
  function automatic bit err_fill(bit [LA_W-1:0] la);
    return err_mode && !err_ans(la) && (la % 31 == 7);
  endfunction
  function automatic bit err_wr(bit [LA_W-1:0] la);
    return err_mode && (la % 37 == 5);
  endfunction

  typedef struct {
    bit [LA_W-1:0] la;
    int lo;
    int hi;
    bit last;
    bit [1:0] resp;
  } beat_t;

  class burst_c;
    int id;
    bit [PA_W-1:0] addr;
    int len;
    int size;
    int btype;
    int user;
    bit [1:0] err;
    beat_t beats[$];
    bit [DATA_W-1:0] wdata[$];
    bit [STRB_W-1:0] wstrb[$];
    bit [LA_W-1:0] run_la[$];
    int nlines;
    int done_lines;
    bit [1:0] worst;
    longint t_ar;
    longint t_r;
    int beat_ptr;
  endclass

  function automatic bit [PA_W-1:0] beat_addr(burst_c b, int k);
    int bytes = 1 << b.size;
    bit [PA_W-1:0] al = b.addr & ~(PA_W'(bytes - 1));
    if (b.btype == 0) return b.addr;
    if (b.btype == 2) begin
      int cont = bytes * (b.len + 1);
      bit [PA_W-1:0] base = b.addr & ~(PA_W'(cont - 1));
      return base + PA_W'((int'(b.addr - base) + k * bytes) % cont);
    end
    return (k == 0) ? b.addr : al + PA_W'(k * bytes);
  endfunction

  // fill in beats, line runs and error kind from the burst fields
  function automatic void build(burst_c b, bit is_write);
    bit [LA_W-1:0] prev_la;
    int bytes = 1 << b.size;
    b.err = (slice_of(b.addr) != 0) ? RESP_DECERR : (b.btype == 0) ? RESP_SLVERR : RESP_OKAY;
    b.beats.delete();
    b.run_la.delete();
    for (int k = 0; k <= b.len; k++) begin
      beat_t bt;
      bit [PA_W-1:0] a = beat_addr(b, k);
      bt.la   = a[PA_W-1:OFF_W];
      bt.hi   = int'(a[5:0] | 6'(bytes - 1));
      bt.lo   = int'(a[5:0]);
      bt.last = (k == b.len);
      if (b.err != RESP_OKAY) bt.resp = b.err;
      else if (!is_write && (err_ans(bt.la) || err_fill(bt.la))) bt.resp = RESP_SLVERR;
      else bt.resp = RESP_OKAY;
      b.beats.push_back(bt);
      if (b.err == RESP_OKAY && (k == 0 || bt.la != prev_la)) b.run_la.push_back(bt.la);
      prev_la = bt.la;
    end
    b.nlines = b.run_la.size();
    b.worst  = b.err;
  endfunction

  // random legal burst in a page
  function automatic burst_c rand_burst(bit [PA_W-1:0] page, int id, int max_lines);
    burst_c b = new();
    int bytes;
    b.id   = id;
    b.size = $urandom_range(6);
    if ($urandom_range(3) == 0) b.size = 6;
    bytes   = 1 << b.size;
    b.btype = ($urandom_range(2) == 0) ? 2 : 1;
    if (b.btype == 2) begin
      int l[4] = '{1, 3, 7, 15};
      b.len  = l[$urandom_range(3)];
      b.addr = page | PA_W'($urandom_range(4095) & ~(bytes - 1));
    end else begin
      int maxb = (max_lines * 64) / bytes;
      b.addr = page | PA_W'($urandom_range(4095));
      if (maxb > 256) maxb = 256;
      b.len = $urandom_range(maxb - 1);
      while (((b.addr & 12'hfff) & ~(bytes - 1)) + (b.len + 1) * bytes > 4096) b.len = b.len / 2;
    end
    b.user = int'(page[PAGE_W+:AXI_USER_W]);
    return b;
  endfunction

  // ------------------------------------------------------------------ traffic state
  longint cyc = 0;
  int errors = 0;
  burst_c ar_q[$];
  burst_c aw_q[$];
  burst_c w_q[$];
  int w_beat = 0;
  burst_c r_exp[int][$];
  burst_c b_exp[int][$];
  int reads_open = 0;
  int writes_open = 0;

  typedef struct {
    bit [DATA_W-1:0] data;
    bit [STRB_W-1:0] strb;
    burst_c b;
  } wline_t;
  wline_t exp_w[bit [LA_W-1:0]][$];

  // pipe model
  typedef struct {
    bit wr;
    int pipe;
    bit [LA_W-1:0] la;
    int idx;
    int part;
    longint t;
  } req_t;
  req_t pipe_q[$];
  typedef struct {
    int rob;
    bit [LA_W-1:0] la;
    bit [DATA_W-1:0] data;
    bit [1:0] resp;
    longint t;
  } ret_t;
  ret_t dat_q[$];
  ret_t msh_l[$];
  bit msh_busy = 0;
  bit [LA_W-1:0] msh_la;
  typedef struct {
    int wdb;
    burst_c b;
    longint t;
  } wdone_t;
  wdone_t wdone_l[$];

  int rd_refuse_pct = 0;
  int wr_refuse_pct = 0;
  int wr_pend_pct = 30;
  int hit_pct = 70;
  int ready_pct = 90;
  int rready_pct = 100;
  int bready_pct = 100;
  int evt_pct = 5;
  int now_pct = 20;
  int ar_pct = 80;
  int wdone_delay = 50;
  int force_refuse = 0;
  int miss_part = -1;
  // cycles added to every miss of miss_part
  int miss_extra = 0;
  // a pipe whose read receive buffer stays full
  int rd_hold_pipe = -1;
  int rd_alt_pipe = -1;
  // partitions whose read lines are all refused, ready for retry at once, and on the quota once
  // stuck_quota is set
  bit [PARTS-1:0] stuck_parts = '0;
  bit stuck_quota = 0;
  longint ret_time[bit [LA_W-1:0]];
  longint ret_due[bit [LA_W-1:0]];
  int n_rd_req = 0, n_wr_req = 0, n_refuse = 0, n_pend = 0, n_beats = 0, n_bursts = 0;

  // returns taken and still in the receive buffers: the data RAM's write port takes one of them
  // per cycle, and R can take the other head in the same cycle
  int ret_held = 0;
  int ret_held_max = 0;
  int ret_taken = 0;
  int ret_chances = 0;
  int ret_both = 0;
  bit [LA_W-1:0] force_la;
  longint first_req[bit [LA_W-1:0]];
  int req_count[bit [LA_W-1:0]];
  bit [LA_W-1:0] req_log[$];
  longint first_rvalid[int];

  // quota model: lines of quota_part that are not full-line writes each need one of quota_max
  // slots, held from their commit for a random time; a line refused for want of one is marked
  // until it commits, and no new line of its partition may be sent from the third cycle on
  int quota_part = -1;
  int quota_max = 1;
  // the quota stands for WB_MAX instead of MSHR_MAX: full-line writes need it too, a refusal wakes
  // on a write-back buffer event, and a release is such an event
  bit quota_wb = 0;
  int quota_held = 0;
  longint quota_rel[$];
  bit rd_open[int];
  bit wr_open[int];
  bit rd_mark[int];
  bit wr_mark[int];
  int mark_count[PARTS];
  bit [PARTS-1:0] mark_h[3] = '{default: '0};
  int n_quota_refuse = 0;
  int n_quota_alloc = 0;
  int n_quota_full = 0;
  int n_quota_other_behind = 0;
  // mshr wake events by partition, and the answer cycle of the last MSHR_MAX refusal of a line
  longint last_wake[PARTS] = '{default: -1};
  longint rd_quota_ans[int];
  longint wr_quota_ans[int];
  int n_multi_wake = 0;
  int n_quota_retry = 0;
  // line requests of a stream of single-line reads: AR cycles of lines not yet taken by a pipe,
  // cycles in which a line was due and no pipe was offered one, and lines taken
  // read line requests by cycle and partition
  typedef struct {
    longint t;
    bit [LA_W-1:0] la;
    int part;
  } req_rec_t;
  req_rec_t req_hist[$];
  // partitions of the turns at the line-request port, by cycle
  req_rec_t turn_hist[$];
  bit stream_on = 0;
  longint stream_ar[$];
  int stream_gaps = 0;
  int stream_taken = 0;
  int stream_stalls = 0;
  bit wr_early[int];
  int n_mshr_wait = 0;
  int limit_part = -1;
  int limit_reads = 0;
  int limit_writes = 0;
  int limit_reads_max = 0;
  int limit_writes_max = 0;
  int wr_early_part[int];

  // a write with a younger write of another partition to its line behind it
  function automatic bit other_behind(bit [LA_W-1:0] la, int part);
    if (!exp_w.exists(la)) return 0;
    for (int k = 1; k < exp_w[la].size(); k++) if (exp_w[la][k].b.user % PARTS != part) return 1;
    return 0;
  endfunction
  int n_other_in_wait = 0;
  longint wait_start = 0;
  longint wait_max = 0;

  function automatic bit [PARTS-1:0] marked_now();
    bit [PARTS-1:0] m = '0;
    for (int q = 0; q < PARTS; q++) m[q] = (mark_count[q] > 0);
    return m;
  endfunction

  // new lines that went ahead of a waiting retry since the last retry
  localparam int RETRY_PASS_MAX = 3;
  int retry_passed = 0;
  int retry_passed_max = 0;
  // turns of other partitions ahead of a waiting retry in cycles in which it could go, until its
  // partition has a turn: two while its partition had two of the last three, then at most
  // PARTS - 1 toward its pipe, each with at most one toward the other pipe, and one more toward the
  // other pipe
  localparam int RETRY_OTHERS_MAX = 2 * PARTS + 1;
  int retry_others = 0;
  int retry_others_max = 0;

  task automatic fail(string msg);
    errors++;
    $error("%0t: %s", $time, msg);
  endtask

  function automatic bit chance(int pct);
    return ($urandom_range(99) < pct);
  endfunction

  // ------------------------------------------------------------------ the cycle
  always @(posedge clk) begin
    if (rst_n) tick();
  end

  task automatic tick();
    begin
      cyc++;
      if (cyc > WATCHDOG) begin
        $error("watchdog: %0d reads and %0d writes still open", reads_open, writes_open);
        $display("TEST FAILED");
        $fatal(1);
      end

      // ---------------- ar
      if (s_arvalid && s_arready && stream_on) stream_ar.push_back(cyc);
      if (s_arvalid && s_arready) begin
        burst_c b = ar_q.pop_front();
        b.t_ar = cyc;
        r_exp[b.id].push_back(b);
        s_arvalid <= 1'b0;
      end
      if ((!s_arvalid || s_arready) && ar_q.size() > 0 && chance(ar_pct)) begin
        burst_c b = ar_q[0];
        s_arvalid <= 1'b1;
        s_arid <= AXI_ID_W'(b.id);
        s_araddr <= b.addr;
        s_arlen <= 8'(b.len);
        s_arsize <= 3'(b.size);
        s_arburst <= 2'(b.btype);
        s_aruser <= AXI_USER_W'(b.user);
        s_arlock <= 1'($urandom_range(1));
      end

      // ---------------- r
      if (s_rvalid && s_rready) begin
        int id = int'(s_rid);
        if (!first_rvalid.exists(id)) first_rvalid[id] = cyc;
        if (!r_exp.exists(id) || r_exp[id].size() == 0)
          fail($sformatf("r beat for idle id %0h", id));
        else begin
          burst_c b = r_exp[id][0];
          beat_t bt = b.beats[b.beat_ptr];
          bit [DATA_W-1:0] want = mem_rd(bt.la);
          if (b.beat_ptr == 0) b.t_r = cyc;
          if (s_rresp != bt.resp)
            fail($sformatf("id %0h beat %0d resp %0d want %0d", id, b.beat_ptr, s_rresp, bt.resp));
          if (s_rlast != bt.last)
            fail($sformatf("id %0h beat %0d rlast %0d want %0d", id, b.beat_ptr, s_rlast, bt.last));
          if (bt.resp == RESP_OKAY)
            for (int i = bt.lo; i <= bt.hi; i++)
            if (s_rdata[i*8+:8] !== want[i*8+:8]) begin
              fail($sformatf(
                   "id %0h beat %0d line %0h byte %0d data %0h want %0h",
                   id,
                   b.beat_ptr,
                   bt.la,
                   i,
                   s_rdata[i*8+:8],
                   want[i*8+:8]
                   ));
              break;
            end
          b.beat_ptr++;
          n_beats++;
          if (bt.last) begin
            void'(r_exp[id].pop_front());
            reads_open--;
          end
        end
      end
      s_rready <= chance(rready_pct);

      // ---------------- aw and w
      if (s_awvalid && s_awready) begin
        burst_c b = aw_q.pop_front();
        w_q.push_back(b);
        b_exp[b.id].push_back(b);
        s_awvalid <= 1'b0;
      end
      if ((!s_awvalid || s_awready) && aw_q.size() > 0 && chance(80)) begin
        burst_c b = aw_q[0];
        s_awvalid <= 1'b1;
        s_awid <= AXI_ID_W'(b.id);
        s_awaddr <= b.addr;
        s_awlen <= 8'(b.len);
        s_awsize <= 3'(b.size);
        s_awburst <= 2'(b.btype);
        s_awuser <= AXI_USER_W'(b.user);
        s_awlock <= 1'($urandom_range(1));
      end
      if (s_wvalid && s_wready) begin
        w_beat++;
        if (w_beat > w_q[0].len) begin
          void'(w_q.pop_front());
          w_beat = 0;
        end
        s_wvalid <= 1'b0;
      end
      if ((!s_wvalid || s_wready) && w_q.size() > 0 && chance(85)) begin
        s_wvalid <= 1'b1;
        s_wdata  <= w_q[0].wdata[w_beat];
        s_wstrb  <= w_q[0].wstrb[w_beat];
        s_wlast  <= (w_beat == w_q[0].len);
      end

      // ---------------- b
      if (s_bvalid && s_bready) begin
        int id = int'(s_bid);
        if (!b_exp.exists(id) || b_exp[id].size() == 0) fail($sformatf("b for idle id %0h", id));
        else begin
          burst_c b = b_exp[id].pop_front();
          if (b.done_lines != b.nlines)
            fail($sformatf(
                 "b id %0h before its lines completed (%0d of %0d)", id, b.done_lines, b.nlines));
          if (s_bresp != b.worst)
            fail($sformatf("b id %0h resp %0d want %0d", id, s_bresp, b.worst));
          writes_open--;
        end
      end
      s_bready <= chance(bready_pct);

      pipe_cycle();
    end
  endtask

  // ------------------------------------------------------------------ pipes
  task automatic pipe_cycle();
    bit [WAKE_W-1:0] evt;
    bit [PARTS-1:0] wake_parts;
    tag_rans_valid  <= '0;
    tag_wans_valid  <= '0;
    tag_wdb_rd_en   <= '0;
    msh_wdone_valid <= 1'b0;

    // requests into stage 1
    for (int p = 0; p < PIPES; p++) begin
      if (axs_rd_valid[p] && tag_rd_ready[p]) begin
        req_t r;
        r.wr = 0;
        r.pipe = p;
        r.la = axs_rd_addr[p*LA_W+:LA_W];
        r.idx = int'(axs_rd_rob[p*ROB_W+:ROB_W]);
        r.part = int'(axs_rd_part[p*PART_W+:PART_W]);
        r.t = cyc + 4;
        if (int'(set_of(r.la) [0]) != p) fail($sformatf("read line %0h sent to pipe %0d", r.la, p));
        if (r.part != int'(r.la[PAGE_W-OFF_W+:PART_W]))
          fail($sformatf("read line %0h partition %0d", r.la, r.part));
        if (rd_quota_ans.exists(r.idx)) begin
          if (last_wake[r.part] < rd_quota_ans[r.idx] - 1)
            fail($sformatf("read line %0h retried before a wake of partition %0d", r.la, r.part));
          n_quota_retry++;
          rd_quota_ans.delete(r.idx);
        end
        if (!rd_open.exists(r.idx)) begin
          if (quota_part >= 0 && r.part != quota_part && mark_h[2][quota_part]) n_other_in_wait++;
        end
        rd_open[r.idx] = 1;
        if (!first_req.exists(r.la)) first_req[r.la] = cyc;
        req_count[r.la] = req_count.exists(r.la) ? req_count[r.la] + 1 : 1;
        req_log.push_back(r.la);
        req_hist.push_back('{cyc, r.la, r.part});
        n_rd_req++;
        pipe_q.push_back(r);
      end
      if (axs_wr_valid[p] && tag_wr_ready[p]) begin
        req_t r;
        r.wr = 1;
        r.pipe = p;
        r.la = axs_wr_addr;
        r.idx = int'(axs_wr_wdb);
        r.part = int'(axs_wr_part);
        r.t = cyc + 4;
        if (int'(set_of(r.la) [0]) != p)
          fail($sformatf("write line %0h sent to pipe %0d", r.la, p));
        if (exp_w.exists(r.la) && exp_w[r.la].size() > 0 && r.part != exp_w[r.la][0].b.user % PARTS)
          fail($sformatf("write line %0h partition %0d", r.la, r.part));
        if (wr_quota_ans.exists(r.idx)) begin
          if (last_wake[r.part] < wr_quota_ans[r.idx] - 1)
            fail($sformatf("write line %0h retried before a wake of partition %0d", r.la, r.part));
          n_quota_retry++;
          wr_quota_ans.delete(r.idx);
        end
        n_wr_req++;
        wr_open[r.idx] = 1;
        foreach (wdone_l[i])
        if (wdone_l[i].wdb == r.idx)
          fail($sformatf("wdb %0d issued again before its merged write completed", r.idx));
        if (!exp_w.exists(r.la) || exp_w[r.la].size() == 0)
          fail($sformatf("unexpected write line %0h", r.la));
        else if (axs_wr_full != (&exp_w[r.la][0].strb))
          fail($sformatf("write line %0h full flag %0d", r.la, axs_wr_full));
        pipe_q.push_back(r);
      end
    end

    // a line accepted on AR two cycles ago or earlier is offered in every cycle until a pipe
    // takes it; each pipe takes at most one line per cycle
    if (stream_on) begin
      if (stream_ar.size() > 0 && stream_ar[0] <= cyc - 2) begin
        if (axs_rd_valid == '0) stream_gaps++;
        else if ((axs_rd_valid & tag_rd_ready) == '0) stream_stalls++;
      end
      for (int p = 0; p < PIPES; p++) begin
        if (axs_rd_valid[p] && tag_rd_ready[p]) begin
          stream_taken++;
          if (stream_ar.size() > 0) void'(stream_ar.pop_front());
          else fail("line request of the stream with no line accepted on AR");
        end
      end
    end

    // turns taken ahead of a waiting retry in cycles in which its pipe has room: new lines of its
    // own partition at most RETRY_PASS_MAX since it last went, whatever their pipe, and new lines
    // and held splits of other partitions until its partition has a turn; cycles in which its pipe
    // has no room and error splits count for neither
    if (!dut.retry_valid || dut.u_rsplit.retry_fire) begin
      retry_passed = 0;
      retry_others = 0;
    end else if (dut.u_rsplit.split_take && !dut.u_rsplit.sel_err) begin
      bit could = dut.u_rsplit.pipe_room[dut.retry_pipe];
      if (dut.u_rsplit.sel_part == dut.retry_part) begin
        retry_others = 0;
        if (could && !dut.u_rsplit.sel_held) begin
          retry_passed++;
          if (retry_passed > retry_passed_max) retry_passed_max = retry_passed;
          if (retry_passed > RETRY_PASS_MAX)
            fail($sformatf("read line %0h is the %0d-th new line of its partition ahead of a waiting retry",
                           dut.u_rsplit.new_addr, retry_passed));
        end
      end else if (could) begin
        retry_others++;
        if (retry_others > retry_others_max) retry_others_max = retry_others;
        if (retry_others > RETRY_OTHERS_MAX)
          fail($sformatf("line %0h is the %0d-th turn of another partition ahead of a waiting retry",
                         dut.u_rsplit.sel_addr, retry_others));
      end
    end

    if (dut.u_rsplit.turn_done) turn_hist.push_back('{cyc, '0, int'(dut.u_rsplit.turn_part)});

    // line requests taken toward the pipes: none of a waiting partition unless it was refused
    // before, or, for a write made before the wait, another partition's write waits behind it
    if (dut.u_rsplit.rd_accept && (!dut.u_rsplit.retry_go || dut.u_rob.hold_new_q)) begin
      int part = int'(dut.u_rsplit.new_part);
      if (mark_h[2][part])
        fail($sformatf("new read line %0h of partition %0d taken while it waits on its quota",
                       dut.u_rsplit.new_addr, part));
    end
    if (dut.u_wr.iss_valid && !dut.u_wr.sl_sent[dut.u_wr.iss_idx]) begin
      int w = int'(dut.u_wr.iss_idx);
      int part = int'(dut.u_wr.sl_part[w]);
      bit [LA_W-1:0] la = dut.u_wr.sl_la[w];
      if (mark_h[2][part]) begin
        if (!other_behind(la, part) || !wr_early[w])
          fail($sformatf("new write line %0h of partition %0d taken while it waits on its quota", la, part));
        else n_quota_other_behind++;
      end
    end
    // a write slot counts as made before the wait once its partition did not wait in a cycle
    foreach (wr_early[w]) if (!mark_h[2][wr_early_part[w]]) wr_early[w] = 1;
    if (dut.u_wr.mk_fire) begin
      int w = int'(dut.u_wr.mk_slot);
      wr_early_part[w] = int'(dut.u_wr.mk_part);
      wr_early[w] = !mark_h[2][wr_early_part[w]];
      if (mark_h[2][wr_early_part[w]] && (&dut.u_wr.mk_strb)) n_quota_full++;
    end

    // releases: a quota slot when one is due, otherwise a release of another partition
    if (axs_quota_wait != mark_h[2])
      fail($sformatf("quota wait %b, marked lines three cycles ago %b", axs_quota_wait, mark_h[2]));
    if ((axs_mshr_wait & ~mark_h[2]) != '0 || (quota_wb && axs_mshr_wait != '0))
      fail($sformatf("mshr wait %b, marked lines three cycles ago %b", axs_mshr_wait, mark_h[2]));
    if (axs_mshr_wait != '0) n_mshr_wait++;

    // entries and slots held by the limited partition
    if (limit_part >= 0) begin
      int reads = 0;
      int writes = 0;
      for (int i = 0; i < ROBS; i++)
        if (dut.u_rob.ent_valid[i] && int'(dut.u_rob.ent_part[i]) == limit_part) reads++;
      for (int i = 0; i < WDBS; i++)
        if ((dut.u_wr.sl_valid[i] || dut.u_wr.pend[i]) && int'(dut.u_wr.sl_part[i]) == limit_part) writes++;
      if (reads > limit_reads) fail($sformatf("partition %0d holds %0d reorder entries, limit %0d", limit_part, reads, limit_reads));
      if (writes > limit_writes)
        fail($sformatf("partition %0d holds %0d write slots, limit %0d", limit_part, writes, limit_writes));
      if (reads > limit_reads_max) limit_reads_max = reads;
      if (writes > limit_writes_max) limit_writes_max = writes;
    end
    evt[WAKE_MSHR] = chance(evt_pct);
    evt[WAKE_WBB]  = chance(evt_pct);
    wake_parts = PARTS'($urandom);
    if (quota_part >= 0) begin
      wake_parts[quota_part] = 1'b0;
      if (wake_parts == '0) wake_parts[PART_W'(quota_part + 1 + $urandom_range(PARTS - 2))] = 1'b1;
      if (quota_rel.size() > 0 && quota_rel[0] <= cyc) begin
        void'(quota_rel.pop_front());
        quota_held--;
        if (quota_wb) evt[WAKE_WBB] = 1'b1;
        else begin
          evt[WAKE_MSHR] = 1'b1;
          wake_parts[quota_part] = 1'b1;
        end
      end
    end
    if (wake_parts == '0) wake_parts[$urandom_range(PARTS - 1)] = 1'b1;
    if (!evt[WAKE_MSHR]) wake_parts = '0;
    for (int q = 0; q < PARTS; q++) if (wake_parts[q]) last_wake[q] = cyc;
    if (wake_parts != '0 && $countones(wake_parts) > 1) n_multi_wake++;
    msh_free_evt <= evt[WAKE_MSHR];
    wbb_free_evt <= evt[WAKE_WBB];
    msh_wake_part <= wake_parts;

    // write data reads two cycles before commit
    foreach (pipe_q[i]) begin
      if (pipe_q[i].wr && pipe_q[i].t == cyc + 2) begin
        tag_wdb_rd_en[pipe_q[i].pipe] <= 1'b1;
        tag_wdb_rd_idx[pipe_q[i].pipe*WDB_W+:WDB_W] <= WDB_W'(pipe_q[i].idx);
      end
    end

    // commits
    for (int i = 0; i < pipe_q.size(); i++) begin
      if (pipe_q[i].t == cyc) begin
        req_t r = pipe_q[i];
        bit refuse;
        bit [WAKE_W-1:0] wake = $urandom_range(1) ? 2'b01 : 2'b10;
        bit now = chance(now_pct);
        bit quota = 0;
        pipe_q.delete(i);
        i--;
        refuse = r.wr ? chance(wr_refuse_pct) : chance(rd_refuse_pct);
        if (force_refuse > 0 && r.la == force_la) begin
          refuse = 1;
          force_refuse--;
        end
        if (!refuse && r.part == quota_part && (quota_wb ||
            !(r.wr && exp_w.exists(r.la) && exp_w[r.la].size() > 0 && (&exp_w[r.la][0].strb)))) begin
          if (quota_held >= quota_max) begin
            refuse = 1;
            quota = 1;
            wake = quota_wb ? 2'b10 : 2'b01;
            n_quota_refuse++;
          end else begin
            quota_held++;
            n_quota_alloc++;
            quota_rel.push_back(cyc + 20 + $urandom_range(60));
          end
        end
        if (!r.wr && stuck_parts[r.part]) begin
          refuse = 1;
          now = 1;
          if (stuck_quota) begin
            quota = 1;
            wake = 2'b10;
          end
        end
        n_refuse += int'(refuse);

        // marks as the slave keeps them
        if (quota && !(r.wr ? wr_mark.exists(r.idx) : rd_mark.exists(r.idx))) begin
          if (mark_count[r.part] == 0) wait_start = cyc;
          mark_count[r.part]++;
          if (r.wr) wr_mark[r.idx] = 1;
          else rd_mark[r.idx] = 1;
        end
        if (quota && !quota_wb && !stuck_parts[r.part]) begin
          if (r.wr) wr_quota_ans[r.idx] = cyc;
          else rd_quota_ans[r.idx] = cyc;
        end
        if (!refuse) begin
          if (r.wr ? wr_mark.exists(r.idx) : rd_mark.exists(r.idx)) begin
            mark_count[r.part]--;
            if (mark_count[r.part] == 0 && cyc - wait_start > wait_max) wait_max = cyc - wait_start;
          end
          if (r.wr) begin
            wr_mark.delete(r.idx);
            wr_open.delete(r.idx);
          end else begin
            rd_mark.delete(r.idx);
            rd_open.delete(r.idx);
          end
        end

        if (!r.wr) begin
          tag_rans_valid[r.pipe] <= 1'b1;
          tag_rans_rob[r.pipe*ROB_W+:ROB_W] <= ROB_W'(r.idx);
          tag_rans_wake[r.pipe*WAKE_W+:WAKE_W] <= wake;
          tag_rans_now[r.pipe] <= now;
          tag_rans_quota[r.pipe] <= quota;
          tag_rans_resp[r.pipe*2+:2] <= RESP_OKAY;
          if (refuse) tag_rans_kind[r.pipe*2+:2] <= RANS_REFUSE;
          else if (err_ans(r.la)) begin
            tag_rans_kind[r.pipe*2+:2] <= RANS_ERROR;
            tag_rans_resp[r.pipe*2+:2] <= RESP_SLVERR;
          end else begin
            ret_t d;
            tag_rans_kind[r.pipe*2+:2] <= RANS_ACCEPT;
            d.rob  = r.idx;
            d.la   = r.la;
            d.data = mem_rd(r.la);
            d.resp = err_fill(r.la) ? RESP_SLVERR : RESP_OKAY;
            if (!err_fill(r.la) && r.part != miss_part && chance(hit_pct)) begin
              d.t = cyc + 1;
              ret_due[r.la] = d.t;
              dat_q.push_back(d);
            end else begin
              d.t = cyc + 5 + $urandom_range(60) + ((r.part == miss_part) ? miss_extra : 0);
              msh_l.push_back(d);
            end
          end
        end else begin
          tag_wans_valid[r.pipe] <= 1'b1;
          tag_wans_wdb[r.pipe*WDB_W+:WDB_W] <= WDB_W'(r.idx);
          tag_wans_wake[r.pipe*WAKE_W+:WAKE_W] <= wake;
          tag_wans_now[r.pipe] <= now;
          tag_wans_quota[r.pipe] <= quota;
          tag_wans_resp[r.pipe*2+:2] <= RESP_OKAY;
          if (refuse) tag_wans_kind[r.pipe*2+:2] <= WANS_REFUSE;
          else begin
            wline_t w = exp_w[r.la].pop_front();
            bit [DATA_W-1:0] got = axs_wdb_rd_data[r.pipe*DATA_W+:DATA_W];
            bit [STRB_W-1:0] gots = axs_wdb_rd_strb[r.pipe*STRB_W+:STRB_W];
            bit [DATA_W-1:0] m = mem_rd(r.la);
            if (gots !== w.strb)
              fail($sformatf("write line %0h strobe %0h want %0h", r.la, gots, w.strb));
            for (int k = 0; k < STRB_W; k++)
            if (w.strb[k]) begin
              if (got[k*8+:8] !== w.data[k*8+:8]) begin
                fail($sformatf(
                     "write line %0h byte %0d data %0h want %0h (order or merge)",
                     r.la,
                     k,
                     got[k*8+:8],
                     w.data[k*8+:8]
                     ));
                break;
              end
              m[k*8+:8] = w.data[k*8+:8];
            end
            if (err_wr(r.la)) begin
              tag_wans_kind[r.pipe*2+:2] <= WANS_DONE;
              tag_wans_resp[r.pipe*2+:2] <= RESP_SLVERR;
              if (w.b.worst < RESP_SLVERR) w.b.worst = RESP_SLVERR;
              w.b.done_lines++;
            end else begin
              mem[r.la] = m;
              if (chance(wr_pend_pct)) begin
                wdone_t wd;
                tag_wans_kind[r.pipe*2+:2] <= WANS_PENDING;
                n_pend++;
                wd.wdb = r.idx;
                wd.b   = w.b;
                wd.t   = cyc + 3 + $urandom_range(wdone_delay);
                wdone_l.push_back(wd);
              end else begin
                tag_wans_kind[r.pipe*2+:2] <= WANS_DONE;
                w.b.done_lines++;
              end
            end
          end
        end
      end
    end

    // line data returns: while at most one return is held, neither buffer is full, so every
    // return offered must be taken
    begin
      int got = int'(dat_rret_valid && axs_dret_ready) + int'(msh_rret_valid && axs_mret_ready);
      if (ret_held <= 1) begin
        ret_chances += int'(dat_rret_valid) + int'(msh_rret_valid);
        if (dat_rret_valid && !axs_dret_ready) fail($sformatf("hit return refused with %0d held", ret_held));
        if (msh_rret_valid && !axs_mret_ready) fail($sformatf("miss return refused with %0d held", ret_held));
      end
      if (dat_rret_valid && msh_rret_valid) ret_both++;
      ret_taken += got;
      ret_held += got;
      if (ret_held > 0) ret_held--;
      if ((dut.u_rob.r_byp_dat && !dut.u_rob.ret_dat) || (dut.u_rob.r_byp_msh && !dut.u_rob.ret_msh))
        ret_held--;
      if (ret_held > ret_held_max) ret_held_max = ret_held;
      if (ret_held > 4) fail($sformatf("%0d returns held, more than the buffers hold", ret_held));
    end
    if (dat_rret_valid && axs_dret_ready) begin
      ret_time[dat_q[0].la] = cyc;
      void'(dat_q.pop_front());
    end
    if (dat_q.size() > 0 && dat_q[0].t <= cyc) begin
      dat_rret_valid <= 1'b1;
      dat_rret_rob   <= ROB_W'(dat_q[0].rob);
      dat_rret_data  <= dat_q[0].data;
      dat_rret_resp  <= dat_q[0].resp;
      if (dat_rret_valid && axs_dret_ready && dat_q.size() == 0) dat_rret_valid <= 1'b0;
    end else if (!dat_rret_valid || axs_dret_ready) begin
      dat_rret_valid <= 1'b0;
    end
    if (msh_rret_valid && axs_mret_ready) begin
      ret_time[msh_la] = cyc;
      msh_busy = 0;
      msh_rret_valid <= 1'b0;
    end
    if (!msh_busy) begin
      int pick = -1;
      for (int i = 0; i < msh_l.size(); i++)
      if (msh_l[i].t <= cyc && (pick < 0 || chance(30))) pick = i;
      if (pick >= 0) begin
        msh_busy = 1;
        msh_la   = msh_l[pick].la;
        msh_rret_valid <= 1'b1;
        msh_rret_rob   <= ROB_W'(msh_l[pick].rob);
        msh_rret_data  <= msh_l[pick].data;
        msh_rret_resp  <= msh_l[pick].resp;
        msh_l.delete(pick);
      end
    end

    // write completions of merged writes
    for (int i = 0; i < wdone_l.size(); i++) begin
      if (wdone_l[i].t <= cyc) begin
        msh_wdone_valid <= 1'b1;
        msh_wdone_wdb   <= WDB_W'(wdone_l[i].wdb);
        msh_wdone_resp  <= RESP_OKAY;
        wdone_l[i].b.done_lines++;
        wdone_l.delete(i);
        break;
      end
    end

    for (int p = 0; p < PIPES; p++) begin
      if (p == rd_alt_pipe) tag_rd_ready[p] <= cyc[0];
      else tag_rd_ready[p] <= chance(ready_pct) && p != rd_hold_pipe;
      tag_wr_ready[p] <= chance(ready_pct);
    end

    mark_h[2] = mark_h[1];
    mark_h[1] = mark_h[0];
    mark_h[0] = marked_now();
  endtask

  // dat_rret holds its item until taken, so a queue head that is not yet due is never shown
  // ------------------------------------------------------------------ stimulus
  task automatic send_read(burst_c b);
    build(b, 0);
    reads_open++;
    n_bursts++;
    ar_q.push_back(b);
  endtask

  // single-line reads of one page on ids 64 to 127 with at most 48 open, in every cycle or in
  // every other one
  task automatic stream_page(ref burst_c open[$], input int count, input bit [PA_W-1:0] page,
                             input bit slow);
    for (int n = 0; n < count; n++) begin
      burst_c s;
      while (open.size() == 48) begin
        @(posedge clk);
        for (int k = open.size() - 1; k >= 0; k--) if (open[k].beat_ptr > open[k].len) open.delete(k);
      end
      s = mk(64 + n % 64, page | PA_W'((n % 64) * 64), 0, 6, 1);
      send_read(s);
      open.push_back(s);
      if (slow) @(posedge clk);
    end
  endtask

  task automatic send_write(burst_c b, int partial_pct);
    bit [LA_W-1:0] la;
    wline_t w;
    build(b, 1);
    b.wdata.delete();
    b.wstrb.delete();
    for (int k = 0; k <= b.len; k++) begin
      bit [DATA_W-1:0] d;
      bit [STRB_W-1:0] s = '0;
      for (int i = 0; i < 16; i++) d[i*32+:32] = $urandom;
      for (int i = b.beats[k].lo; i <= b.beats[k].hi; i++) s[i] = !chance(partial_pct);
      if (b.btype == 0) s = '1;
      b.wdata.push_back(d);
      b.wstrb.push_back(s);
    end
    if (b.err == RESP_OKAY) begin
      w.b = b;
      w.data = '0;
      w.strb = '0;
      la = b.beats[0].la;
      for (int k = 0; k <= b.len; k++) begin
        for (int i = 0; i < STRB_W; i++)
        if (b.wstrb[k][i]) begin
          w.data[i*8+:8] = b.wdata[k][i*8+:8];
          w.strb[i] = 1'b1;
        end
        if (k == b.len || b.beats[k+1].la != b.beats[k].la) begin
          exp_w[b.beats[k].la].push_back(w);
          w.data = '0;
          w.strb = '0;
        end
      end
    end
    writes_open++;
    n_bursts++;
    aw_q.push_back(b);
  endtask

  task automatic wait_idle(int limit);
    int n = 0;
    while ((reads_open > 0 || writes_open > 0) && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (reads_open > 0 || writes_open > 0)
      fail($sformatf("not idle: %0d reads and %0d writes open", reads_open, writes_open));
    repeat (5) @(posedge clk);
  endtask

  function automatic burst_c mk(int id, bit [PA_W-1:0] addr, int len, int size, int btype);
    burst_c b = new();
    b.id = id;
    b.addr = addr;
    b.len = len;
    b.size = size;
    b.btype = btype;
    b.user = int'(addr[PAGE_W+:AXI_USER_W]);
    return b;
  endfunction

  bit [PA_W-1:0] rd_pages[4];
  bit [PA_W-1:0] wr_pages[3];


  initial run_test();

  task automatic run_test();
    burst_c b;
    for (int i = 0; i < 4; i++) rd_pages[i] = page_addr(36'h1000 + 36'(i * 37), 1);
    for (int i = 0; i < 3; i++) wr_pages[i] = page_addr(36'h2000 + 36'(i * 41), 1);

    // reset, then ports stay closed until the tag arrays are ready
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    b = mk(0, rd_pages[0] | 48'h40, 1, 6, 1);
    send_read(b);
    b = mk(0, wr_pages[0] | 48'h40, 1, 6, 1);
    send_write(b, 0);
    repeat (20) begin
      @(posedge clk);
      if (s_arready || s_awready || s_wready) fail("port open before tag arrays ready");
    end
    mnt_ready <= 1'b1;
    wait_idle(200);

    // hit latency, ar to first r beat, idle slice
    hit_pct   = 100;
    ready_pct = 100;
    first_req.delete();
    first_rvalid.delete();
    b = mk(1, rd_pages[1] | 48'h1c0, 0, 6, 1);
    send_read(b);
    wait_idle(200);
    if (first_req[b.beats[0].la] - b.t_ar != 2)
      fail($sformatf("ar to line request %0d cycles", first_req[b.beats[0].la] - b.t_ar));
    if (first_rvalid[1] - b.t_ar != 9)
      fail($sformatf("ar to first r beat %0d cycles, budget 9", first_rvalid[1] - b.t_ar));
    $display("hit latency: request at +%0d, r at +%0d", first_req[b.beats[0].la] - b.t_ar,
             first_rvalid[1] - b.t_ar);

    // narrow wrap that comes back to its first line
    req_log.delete();
    b = mk(2, rd_pages[2] | 48'h020, 3, 5, 2);
    send_read(b);
    wait_idle(200);
    if (req_log.size() != 3 || req_log[0] != b.beats[0].la || req_log[1] != b.beats[0].la + 1 ||
        req_log[2] != b.beats[0].la)
      fail($sformatf("wrap 4x32 at 0x20 made %0d line requests", req_log.size()));
    // every wrap length, narrow and full
    for (int s = 0; s <= 6; s++)
      for (int j = 0; j < 4; j++) begin
        int l[4] = '{1, 3, 7, 15};
        b = mk(3, rd_pages[2] | (PA_W'($urandom_range(4095)) & ~PA_W'((1 << s) - 1)), l[j], s, 2);
        send_read(b);
      end
    wait_idle(5000);

    // back-to-back single-line hits
    begin
      longint t0 = cyc;
      ar_pct = 100;
      for (int n = 0; n < 200; n++) begin
        b = mk(n % IDS, rd_pages[n%4] | PA_W'((n % 64) * 64), 0, 6, 1);
        send_read(b);
      end
      wait_idle(2000);
      ar_pct = 80;
      $display("200 single-line hits in %0d cycles", cyc - t0 - 5);
      if (cyc - t0 - 5 > 200 + 12) fail("single-line hits below one line per cycle");
    end

    // the same stream under random pipe backpressure: a line is offered in every cycle in which
    // one is due, so a line is taken in every cycle in which the pipe of the offer is ready
    begin
      int refuse_was = rd_refuse_pct;
      int ready_was = ready_pct;
      rd_refuse_pct = 0;
      ar_pct = 100;
      ready_pct = 60;
      stream_on = 1;
      for (int n = 0; n < 200; n++) begin
        b = mk(n % IDS, rd_pages[n%4] | PA_W'((n % 64) * 64), 0, 6, 1);
        send_read(b);
      end
      wait_idle(4000);
      stream_on = 0;
      ar_pct = 80;
      ready_pct = ready_was;
      rd_refuse_pct = refuse_was;
      $display("stream under backpressure: %0d lines taken, %0d cycles with an offer refused, %0d cycles with a line due and none offered",
               stream_taken, stream_stalls, stream_gaps);
      if (stream_taken != 200) fail($sformatf("stream under backpressure: %0d of 200 lines taken", stream_taken));
      if (stream_stalls == 0) fail("stream under backpressure: no offer was refused");
      if (stream_gaps != 0) fail($sformatf("stream under backpressure: %0d cycles with a line due and none offered", stream_gaps));
    end

    // long burst of one id beside a single line of another
    first_req.delete();
    b = mk(4, rd_pages[3], 15, 6, 1);
    send_read(b);
    b = mk(5, rd_pages[3] | 48'h800, 0, 6, 1);
    send_read(b);
    wait_idle(500);
    begin
      longint d = first_req[b.beats[0].la] - b.t_ar;
      $display("single line behind a 16-line burst: request at +%0d", d);
      if (d > 4) fail($sformatf("single line of another id waited %0d cycles", d));
    end

    // a partition with four busy ids against a partition with one: partitions take turns at
    // the line-request port, at the data return and on r, so a single-line read waits for at most
    // one line of the other partition at the port, at the data return and from there to r, and
    // its mean latency stays within 15% of the idle hit latency
    begin
      bit [PA_W-1:0] a_page = page_addr(36'h1200, 1);
      bit [PA_W-1:0] b_page;
      bit [PA_W-PAGE_W-1:0] pn = 36'h1201;
      burst_c a_open[$];
      burst_c b_list[$];
      int req_max = 0;
      int r_max = 0;
      int ret_max = 0;
      int ret_r_max = 0;
      int lat_max = 0;
      longint lat_sum = 0;
      do begin
        b_page = page_addr(pn, 1);
        pn++;
      end while (b_page[PAGE_W+:PART_W] == a_page[PAGE_W+:PART_W]);
      miss_part = int'(a_page[PAGE_W+:PART_W]);
      ar_pct = 100;
      first_req.delete();
      ret_time.delete();
      ret_due.delete();
      fork
        for (int n = 0; n < 24; n++) begin
          while (a_open.size() == 4) begin
            @(posedge clk);
            while (a_open.size() > 0 && a_open[0].beat_ptr > a_open[0].len)
            void'(a_open.pop_front());
          end
          b = mk(8 + n % 4, a_page | PA_W'((n % 4) * 1024), 15, 6, 1);
          send_read(b);
          a_open.push_back(b);
        end
        begin
          repeat (40) @(posedge clk);
          for (int n = 0; n < 48; n++) begin
            burst_c bb = mk(12, b_page | PA_W'(n * 64), 0, 6, 1);
            send_read(bb);
            b_list.push_back(bb);
            repeat (5) @(posedge clk);
          end
        end
      join
      wait_idle(5000);
      miss_part = -1;
      ar_pct = 80;
      foreach (b_list[k]) begin
        bit [LA_W-1:0] la = b_list[k].beats[0].la;
        int req_wait = 0;
        int req_allowed = 0;
        int r_wait = int'(b_list[k].t_r - ret_time[la]) - 1;
        int ret_wait = int'(ret_time[la] - ret_due[la]) - 1;
        int lat = int'(b_list[k].t_r - b_list[k].t_ar);
        int own_turns = 0;
        int seen_turns = 0;
        // line requests of the other partition after the earliest cycle of this line's request;
        // one is its fair turn when a line of this partition went just before this one, or when
        // this partition had two of the last three turns before the line could go
        for (int h = turn_hist.size() - 1; h >= 0 && seen_turns < 3; h--) begin
          if (turn_hist[h].t <= b_list[k].t_ar) begin
            seen_turns++;
            if (turn_hist[h].part == int'(b_page[PAGE_W+:PART_W])) own_turns++;
          end
        end
        if (own_turns >= 2) req_allowed = 1;
        foreach (req_hist[h]) begin
          if (req_hist[h].t > b_list[k].t_ar && req_hist[h].t < first_req[la]) begin
            if (req_hist[h].part == int'(b_page[PAGE_W+:PART_W])) req_allowed = 1;
            else if (req_hist[h].t >= b_list[k].t_ar + 2) req_wait++;
          end
        end
        if (req_wait > req_allowed)
          fail($sformatf("single-line read %0h waited %0d line requests of the other partition t_ar %0d req %0d", la, req_wait, b_list[k].t_ar, first_req[la]));
        if (req_wait > req_max) req_max = req_wait;
        if (r_wait > r_max) r_max = r_wait;
        if (ret_wait > ret_max) ret_max = ret_wait;
        if (ret_wait + r_wait > ret_r_max) ret_r_max = ret_wait + r_wait;
        if (lat > lat_max) lat_max = lat;
        lat_sum += lat;
      end
      $display(
          "one id against four: line request wait at most %0d, data return wait at most %0d, r wait at most %0d, latency mean %.2f max %0d",
          req_max, ret_max, r_max, real'(lat_sum) / b_list.size(), lat_max);
      if (ret_max > 1)
        fail($sformatf("single-line read data waited %0d returns of the other partition", ret_max));
      if (ret_r_max > 2)
        fail($sformatf("single-line read waited %0d returns and r beats of the other partition", ret_r_max));
      if (lat_sum * 100 > 115 * 9 * b_list.size())
        fail($sformatf(
             "single-line mean latency %.2f above 115%% of 9", real'(lat_sum) / b_list.size()));
    end

    // misrouted and fixed bursts
    b = mk(1, page_addr(36'h3000, 0) | 48'h40, 3, 6, 1);
    send_read(b);
    b = mk(1, rd_pages[0] | 48'h80, 5, 3, 0);
    send_read(b);
    b = mk(2, page_addr(36'h3001, 0) | 48'h40, 2, 6, 1);
    send_write(b, 0);
    b = mk(2, wr_pages[0] | 48'h80, 3, 4, 0);
    send_write(b, 0);
    b = mk(1, rd_pages[0] | 48'hc0, 0, 6, 1);
    send_read(b);
    wait_idle(2000);

    // same-line partial writes, oldest refused several times
    hit_pct = 70;
    ready_pct = 90;
    wr_pend_pct = 30;
    force_la = wr_pages[1][PA_W-1:OFF_W] + 3;
    force_refuse = 4;
    b = mk(1, {force_la, 6'h00}, 3, 3, 1);
    send_write(b, 30);
    b = mk(1, {force_la, 6'h10}, 3, 3, 1);
    send_write(b, 30);
    b = mk(2, {force_la, 6'h08}, 3, 3, 1);
    send_write(b, 30);
    b = mk(3, {force_la, 6'h00}, 0, 6, 1);
    send_write(b, 50);
    b = mk(2, {force_la, 6'h20}, 1, 4, 2);
    send_write(b, 30);
    wait_idle(5000);
    if (force_refuse != 0) fail("forced refusals not used");

    // refusals that already saw their wake event, with no later event to rely on
    evt_pct = 0;
    now_pct = 100;
    rd_refuse_pct = 40;
    wr_refuse_pct = 40;
    for (int n = 0; n < 40; n++) begin
      b = rand_burst(rd_pages[n%4], n % IDS, 4);
      send_read(b);
      b = rand_burst(wr_pages[n%3], n % IDS, 2);
      send_write(b, 20);
    end
    wait_idle(20000);
    evt_pct = 5;
    now_pct = 20;

    // merged writes that complete late hold their buffer index
    wr_refuse_pct = 0;
    wr_pend_pct = 100;
    wdone_delay = 300;
    for (int n = 0; n < 80; n++) begin
      b = mk(n % IDS, wr_pages[2] | PA_W'((n % 64) * 64), 0, 6, 1);
      send_write(b, 10);
    end
    wait_idle(20000);
    wr_pend_pct = 30;
    wdone_delay = 50;

    // random traffic with refusals, errors and backpressure
    rd_refuse_pct = 15;
    wr_refuse_pct = 15;
    rready_pct = 70;
    bready_pct = 70;
    ready_pct = 80;
    err_mode = 1;
    for (int n = 0; n < 600; n++) begin
      int id = $urandom_range(IDS - 1);
      int k = $urandom_range(99);
      if (k < 55) begin
        b = rand_burst(rd_pages[$urandom_range(3)], id, (k < 10) ? 16 : 4);
        send_read(b);
      end else if (k < 95) begin
        b = rand_burst(wr_pages[$urandom_range(2)], id, 3);
        send_write(b, 25);
      end else if (k < 97) begin
        b = rand_burst(page_addr(36'h3100 + 36'(k), 0), id, 2);
        if (k & 1) send_read(b);
        else send_write(b, 0);
      end else begin
        b = rand_burst(rd_pages[0], id, 2);
        b.btype = 0;
        if (k & 1) send_read(b);
        else send_write(b, 0);
      end
      if ($urandom_range(7) == 0) repeat ($urandom_range(20)) @(posedge clk);
      while (ar_q.size() > 8 || aw_q.size() > 8) @(posedge clk);
    end
    wait_idle(100000);

    // a partition at a quota of one: its refused lines are marked, and its new lines wait until
    // every marked line has committed, while other partitions go on; the quota stands for
    // MSHR_MAX in the first run and for WB_MAX in the second
    for (int run = 0; run < 2; run++) begin
      bit [PA_W-1:0] q_page = rd_pages[1];
      bit [PA_W-1:0] q_wpage;
      bit [PA_W-1:0] o_page[2];
      bit [PA_W-PAGE_W-1:0] pn = 36'h1400;
      quota_part = int'(q_page[PAGE_W+:PART_W]);
      // the testbench checks read data against memory at R, so reads and writes use other pages
      for (int i = 0; i < 2; i++) begin
        do begin
          o_page[i] = page_addr(pn, 1);
          pn++;
        end while (int'(o_page[i][PAGE_W+:PART_W]) == quota_part || (i == 1 && o_page[1] == o_page[0]));
      end
      do begin
        q_wpage = page_addr(pn, 1);
        pn++;
      end while (int'(q_wpage[PAGE_W+:PART_W]) != quota_part || q_wpage == q_page);
      quota_max = 1;
      quota_wb = (run == 1);
      n_quota_refuse = 0;
      n_quota_alloc = 0;
      n_quota_full = 0;
      n_quota_other_behind = 0;
      n_other_in_wait = 0;
      wait_max = 0;
      err_mode = 0;
      rd_refuse_pct = 5;
      wr_refuse_pct = 5;
      rready_pct = 90;
      bready_pct = 90;
      ready_pct = 90;
      for (int n = 0; n < 80; n++) begin
        int id = $urandom_range(IDS - 1);
        int k = $urandom_range(99);
        if (k < 30) begin
          b = rand_burst(q_page, id, (k < 10) ? 16 : 2);
          send_read(b);
        end else if (k < 45) begin
          b = rand_burst(q_wpage, id, 2);
          send_write(b, 30);
        end else if (k < 55) begin
          b = mk(id, q_wpage | PA_W'($urandom_range(63) * 64), 0, 6, 1);
          send_write(b, 0);
        end else if (k < 62) begin
          // a partial write of the waiting partition and one of another partition to its line
          bit [PA_W-1:0] a = q_wpage | PA_W'($urandom_range(63) * 64);
          b = mk(id, a, 0, 6, 1);
          send_write(b, 50);
          b = mk((id + 1) % IDS, a, 0, 6, 1);
          b.user = int'(o_page[1][PAGE_W+:AXI_USER_W]);
          send_write(b, 50);
        end else if (k < 85) begin
          b = rand_burst(o_page[0], id, 2);
          send_read(b);
        end else begin
          b = rand_burst(o_page[1], id, 2);
          send_write(b, 20);
        end
        if ($urandom_range(3) == 0) repeat ($urandom_range(30)) @(posedge clk);
        while (ar_q.size() > 8 || aw_q.size() > 8) @(posedge clk);
      end
      wait_idle(200000);
      quota_part = -1;
      $display(
          "quota of one (%s): %0d lines refused on it, %0d allocations, longest wait %0d cycles, %0d new lines of other partitions sent and %0d full-line writes made during a wait, %0d writes with another partition's write behind taken during a wait",
          quota_wb ? "WB_MAX" : "MSHR_MAX", n_quota_refuse, n_quota_alloc, wait_max, n_other_in_wait, n_quota_full,
          n_quota_other_behind);
      if (n_quota_refuse < 50) fail("too few refusals on the quota");
      if (n_other_in_wait < 10) fail("too few lines of other partitions sent during a quota wait");
      if (n_quota_full == 0) fail("no full-line write made during a quota wait");
      if (n_quota_other_behind == 0)
        fail("no write with another partition's write behind it sent during a quota wait");
      if (axs_quota_wait != '0) fail("quota wait still set at the end");
      quota_wb = 0;
    end

    if (n_mshr_wait == 0) fail("no mshr wait seen");

    // entry limits: partition A may hold two reorder entries and one write slot while its reads
    // miss and its merged writes complete late; B's single-line hits keep their latency
    begin
      bit [PA_W-1:0] a_page = page_addr(36'h1600, 1);
      bit [PA_W-1:0] a_wpage;
      bit [PA_W-1:0] b_page;
      bit [PA_W-PAGE_W-1:0] pn = 36'h1601;
      burst_c b_list[$];
      longint lat_sum = 0;
      do begin
        b_page = page_addr(pn, 1);
        pn++;
      end while (b_page[PAGE_W+:PART_W] == a_page[PAGE_W+:PART_W]);
      do begin
        a_wpage = page_addr(pn, 1);
        pn++;
      end while (a_wpage[PAGE_W+:PART_W] != a_page[PAGE_W+:PART_W]);
      limit_part = int'(a_page[PAGE_W+:PART_W]);
      limit_reads = 2;
      limit_writes = 1;
      csr_part_entries[limit_part*REG_W+:REG_W] = 32'h0001_0002;
      miss_part = limit_part;
      hit_pct = 100;
      rd_refuse_pct = 0;
      wr_refuse_pct = 0;
      wr_pend_pct = 100;
      wdone_delay = 120;
      ready_pct = 100;
      rready_pct = 100;
      bready_pct = 100;
      ar_pct = 100;
      first_req.delete();
      fork
        for (int n = 0; n < 12; n++) begin
          b = mk(n % IDS, a_page | PA_W'((n % 16) * 256), 3, 6, 1);
          send_read(b);
          b = mk(n % IDS, a_wpage | PA_W'(n * 64), 0, 6, 1);
          send_write(b, 50);
        end
        begin
          repeat (40) @(posedge clk);
          for (int n = 0; n < 40; n++) begin
            burst_c bb = mk(12, b_page | PA_W'(n * 64), 0, 6, 1);
            send_read(bb);
            b_list.push_back(bb);
            repeat (8) @(posedge clk);
          end
        end
      join
      wait_idle(50000);
      foreach (b_list[k]) lat_sum += b_list[k].t_r - b_list[k].t_ar;
      $display("entry limits: partition %0d held at most %0d entries and %0d slots, the other's mean latency %.2f",
               limit_part, limit_reads_max, limit_writes_max, real'(lat_sum) / b_list.size());
      if (limit_reads_max != limit_reads || limit_writes_max != limit_writes)
        fail("the limited partition never reached its limits");
      if (lat_sum * 100 > 115 * 9 * b_list.size())
        fail($sformatf("the other partition's mean latency %.2f above 115%% of 9", real'(lat_sum) / b_list.size()));
      csr_part_entries[limit_part*REG_W+:REG_W] = 32'(ROBS) | (32'(WDBS) << 16);
      limit_part = -1;
      miss_part = -1;
      hit_pct = 70;
      wr_pend_pct = 30;
      wdone_delay = 50;
      ready_pct = 90;
      ar_pct = 80;
    end

    // a line for a pipe with room passes the lines that wait for a full pipe: pipe 0 takes no read
    // while four lines for it and then one for pipe 1 arrive, and the line for pipe 1 is taken two
    // cycles after its AR
    begin
      bit [PA_W-1:0] page = rd_pages[0];
      bit [PA_W-1:0] to_pipe0[$];
      bit [PA_W-1:0] to_pipe1[$];
      burst_c held[$];
      burst_c free;
      for (int l = 0; l < 64; l++) begin
        bit [PA_W-1:0] a = page | PA_W'(l * 64);
        if (set_of(a[PA_W-1:OFF_W]) [0]) to_pipe1.push_back(a);
        else to_pipe0.push_back(a);
      end
      hit_pct = 100;
      rd_refuse_pct = 0;
      ready_pct = 100;
      ar_pct = 100;
      rd_hold_pipe = 0;
      first_req.delete();
      for (int n = 0; n < 4; n++) begin
        b = mk(n, to_pipe0[n], 0, 6, 1);
        send_read(b);
        held.push_back(b);
      end
      free = mk(4, to_pipe1[0], 0, 6, 1);
      send_read(free);
      repeat (40) @(posedge clk);
      if (!first_req.exists(free.beats[0].la))
        fail("the line for pipe 1 waited behind the lines for the full pipe 0");
      else if (first_req[free.beats[0].la] - free.t_ar != 2)
        fail($sformatf("the line for pipe 1 was taken %0d cycles after its AR beside a full pipe 0",
                       first_req[free.beats[0].la] - free.t_ar));
      foreach (held[k])
        if (first_req.exists(held[k].beats[0].la)) fail("a read line taken by a pipe that was held full");
      rd_hold_pipe = -1;
      wait_idle(2000);
      $display("line for a pipe with room beside a full pipe: request at +%0d",
               first_req[free.beats[0].la] - free.t_ar);
    end

    // a partition that reads now and then is not held behind one that streams, even for its
    // second line in a row: pairs of single-line reads with their ARs in consecutive cycles, beside
    // 16-line bursts of another partition, are each taken two cycles after their AR
    begin
      bit [PA_W-1:0] a_page = page_addr(36'h1800, 1);
      bit [PA_W-1:0] b_page;
      bit [PA_W-PAGE_W-1:0] pn = 36'h1801;
      burst_c a_open[$];
      burst_c pairs[$];
      int late = 0;
      do begin
        b_page = page_addr(pn, 1);
        pn++;
      end while (b_page[PAGE_W+:PART_W] == a_page[PAGE_W+:PART_W]);
      first_req.delete();
      fork
        begin
          for (int n = 0; n < 60; n++) begin
            while (a_open.size() == 6 || ar_q.size() > 0) begin
              @(posedge clk);
              while (a_open.size() > 0 && a_open[0].beat_ptr > a_open[0].len) void'(a_open.pop_front());
            end
            b = mk(8 + n % 4, a_page | PA_W'((n % 4) * 1024), 15, 6, 1);
            send_read(b);
            a_open.push_back(b);
          end
        end
        begin
          repeat (100) @(posedge clk);
          for (int n = 0; n < 16; n++) begin
            burst_c b1;
            burst_c b2;
            while (ar_q.size() > 0) @(posedge clk);
            b1 = mk(12, b_page | PA_W'(n * 2 * 64), 0, 6, 1);
            b2 = mk(13, b_page | PA_W'((n * 2 + 1) * 64), 0, 6, 1);
            send_read(b1);
            send_read(b2);
            pairs.push_back(b1);
            pairs.push_back(b2);
            repeat (30) @(posedge clk);
          end
        end
      join
      wait_idle(5000);
      foreach (pairs[k]) begin
        longint d = first_req[pairs[k].beats[0].la] - pairs[k].t_ar;
        if (d != 2) late++;
      end
      $display("pairs of single-line reads beside a streaming partition: %0d of %0d lines taken later than two cycles after their AR",
               late, pairs.size());
      if (late != 0) fail($sformatf("%0d lines of the pairs waited for the streaming partition", late));
      ar_pct = 80;
      hit_pct = 70;
      ready_pct = 90;
    end

    // a partition whose pipe has room only every other cycle is not starved by two partitions
    // that stream: A reads lines for pipe 0 and B lines for pipe 1, pipe 0 takes an offer in every
    // other cycle, and a single line of a third partition for pipe 0 waits for at most
    // 2 * PARTS + 1 turns of other partitions in cycles in which it could go, first as a new line
    // and then as a retry after the pipe refuses it once
    begin
      int want_part[3] = '{2, 1, 3};
      bit [PA_W-1:0] pages[3];
      bit [PA_W-1:0] a_lines[$];
      bit [PA_W-1:0] b_lines[$];
      bit [PA_W-1:0] p_line;
      bit [PA_W-PAGE_W-1:0] pn = 36'h3000;
      burst_c p_read;
      bit p_taken = 0;
      bit stream_done = 0;
      int ahead = 0;
      int rooms = 0;
      int ahead_done = -1;
      bit retry_taken = 0;
      int retry_ahead = 0;
      int retry_done = -1;
      for (int k = 0; k < 3; k++) begin
        do begin
          pages[k] = page_addr(pn, 1);
          pn++;
        end while (int'(pages[k][PAGE_W+:PART_W]) != want_part[k]);
      end
      for (int l = 0; l < 64; l++) begin
        bit [PA_W-1:0] a = pages[0] | PA_W'(l * 64);
        bit [PA_W-1:0] bl = pages[1] | PA_W'(l * 64);
        if (!set_of(a[PA_W-1:OFF_W]) [0]) a_lines.push_back(a);
        if (set_of(bl[PA_W-1:OFF_W]) [0]) b_lines.push_back(bl);
      end
      for (int l = 0; l < 64 && p_line == '0; l++) begin
        bit [PA_W-1:0] a = pages[2] | PA_W'(l * 64);
        if (!set_of(a[PA_W-1:OFF_W]) [0]) p_line = a;
      end
      hit_pct = 100;
      rd_refuse_pct = 0;
      ready_pct = 100;
      rready_pct = 100;
      ar_pct = 100;
      ready_pct = 0;
      force_la = p_line[PA_W-1:OFF_W];
      force_refuse = 1;
      fork
        begin
          repeat (20) @(posedge clk);
          ready_pct = 100;
          rd_alt_pipe = 0;
        end
        begin
          for (int n = 0; n < 240; n++) begin
            while (ar_q.size() > 2) @(posedge clk);
            send_read(mk(32 + n % 8, a_lines[n % a_lines.size()], 0, 6, 1));
            send_read(mk(40 + n % 8, b_lines[n % b_lines.size()], 0, 6, 1));
            if (n == 60) begin
              p_read = mk(48, p_line, 0, 6, 1);
              send_read(p_read);
            end
          end
          while (ar_q.size() > 0) @(posedge clk);
          stream_done = 1;
        end
        while (!p_taken) begin
          bit cand;
          @(negedge clk);
          cand = 0;
          for (int s = 0; s < SPLIT_BURSTS; s++)
          if (dut.u_rsplit.slot_head[s] && int'(dut.u_rsplit.slot_part[s]) == want_part[2]) cand = 1;
          if (cand && dut.u_rsplit.pipe_room[0]) begin
            rooms++;
            if (dut.u_rsplit.rd_accept && int'(dut.u_rsplit.new_part) == want_part[2]) p_taken = 1;
            else if (dut.u_rsplit.split_take || dut.u_rsplit.retry_fire) ahead++;
          end
          if (stream_done && ahead_done < 0) ahead_done = ahead;
        end
        begin
          while (!retry_taken) begin
            @(negedge clk);
            if (dut.retry_valid && dut.retry_addr == force_la && dut.u_rsplit.pipe_room[0]) begin
              if (dut.u_rsplit.retry_fire) retry_taken = 1;
              else if (dut.u_rsplit.split_take && !dut.u_rsplit.sel_err) retry_ahead++;
            end
            if (stream_done && retry_done < 0) retry_done = retry_ahead;
          end
        end
      join
      rd_alt_pipe = -1;
      wait_idle(5000);
      $display("line of a third partition beside two streams, its pipe with room every other cycle: taken after %0d turns of others in %0d rooms%s",
               ahead, rooms, (ahead_done >= 0) ? " (after the streams ended)" : "");
      if (ahead_done >= 0) fail("the line of the third partition waited until the streams ended");
      if (ahead > 2 * PARTS + 1)
        fail($sformatf("the line of the third partition waited for %0d turns of others", ahead));
      $display("its retry: taken after %0d turns of others in its pipe's rooms%s", retry_ahead,
               (retry_done >= 0) ? " (after the streams ended)" : "");
      if (retry_done >= 0) fail("the retry of the third partition waited until the streams ended");
      if (retry_ahead > 2 * PARTS + 1)
        fail($sformatf("the retry of the third partition waited for %0d turns of others", retry_ahead));
      hit_pct = 70;
      ready_pct = 90;
      ar_pct = 80;
    end

    // a stream of single-line reads on 64 ids beside single-line reads of another partition with
    // ids of their own, first back to back with every line a hit, then in every other cycle with
    // half of all lines missing, so that both receive buffers carry both partitions: once the
    // stream has taken most of R, a single-line hit waits at R for at most one line of the stream,
    // and its mean latency stays within 15% of the 9-cycle hit latency; with hits alone, R carries
    // a line in at least 95% of the cycles with the stream open
    for (int mode = 0; mode < 2; mode++) begin
      bit [PA_W-1:0] a_page = page_addr(36'h1800 + 36'(mode * 16), 1);
      bit [PA_W-1:0] b_page;
      bit [PA_W-PAGE_W-1:0] pn = 36'h1801 + 36'(mode * 16);
      int a_part;
      burst_c a_open[$];
      burst_c b_list[$];
      int a_beats[longint];
      int r_lines = 0;
      int busy_cycles = 0;
      int ahead_max = 0;
      int b_hits = 0;
      int other_head = 0;
      int dom_skip = 0;
      longint lat_sum = 0;
      bit stream_done = 0;
      do begin
        b_page = page_addr(pn, 1);
        pn++;
      end while (b_page[PAGE_W+:PART_W] == a_page[PAGE_W+:PART_W]);
      a_part = int'(a_page[PAGE_W+:PART_W]);
      hit_pct = (mode == 1) ? 50 : 100;
      rd_refuse_pct = 0;
      ready_pct = 100;
      rready_pct = 100;
      ar_pct = 100;
      ret_time.delete();
      ret_due.delete();
      fork
        begin
          stream_page(a_open, 640, a_page, mode == 1);
          stream_done = 1;
        end
        begin
          repeat (100) @(posedge clk);
          for (int n = 0; n < 48; n++) begin
            burst_c bb = mk(16 + n % 32, b_page | PA_W'(n * 64), 0, 6, 1);
            send_read(bb);
            b_list.push_back(bb);
            repeat (4) @(posedge clk);
          end
        end
        // R beats of the stream by the cycle in which tick() takes them
        while (!stream_done || a_open.size() > 0) begin
          @(negedge clk);
          for (int k = a_open.size() - 1; k >= 0; k--)
          if (a_open[k].beat_ptr > a_open[k].len) a_open.delete(k);
          if (s_rvalid && s_rready && s_rid >= 64 && s_rid < 128) a_beats[cyc+1] = 1;
          if (a_open.size() > 0) begin
            busy_cycles++;
            if (s_rvalid && s_rready) r_lines++;
          end
          if ((dut.u_rob.r_byp_dat && dut.u_rob.ret_msh) || (dut.u_rob.r_byp_msh && dut.u_rob.ret_dat))
            other_head++;
          if (dut.u_rob.dom_q && dut.u_rob.dom_part_q == PART_W'(a_part) &&
              dut.u_rob.part_pend[b_page[PAGE_W+:PART_W]])
            dom_skip++;
        end
      join
      wait_idle(5000);
      foreach (b_list[k]) begin
        bit [LA_W-1:0] la = b_list[k].beats[0].la;
        int ahead = 0;
        if (!ret_due.exists(la)) continue;
        b_hits++;
        for (longint t = ret_time[la] + 1; t < b_list[k].t_r; t++) if (a_beats.exists(t)) ahead++;
        if (ahead > ahead_max) ahead_max = ahead;
        lat_sum += b_list[k].t_r - b_list[k].t_ar;
      end
      $display(
          "stream beside single lines (%s): lines of the stream ahead at r at most %0d, latency mean %.2f, r busy %.3f, %0d loads from the head the port left, %0d cycles with the stream dominant",
          (mode == 1) ? "half missing" : "hits", ahead_max, real'(lat_sum) / b_hits,
          real'(r_lines) / busy_cycles, other_head, dom_skip);
      if (ahead_max > 1)
        fail($sformatf("a single-line read waited at r for %0d lines of the stream", ahead_max));
      if (lat_sum * 100 > 115 * 9 * b_hits)
        fail($sformatf("single-line mean latency %.2f beside the stream above 115%% of 9",
                       real'(lat_sum) / b_hits));
      if (mode == 0 && r_lines * 100 < 95 * busy_cycles)
        fail($sformatf("r carried a line in %0d of %0d cycles with the stream open", r_lines, busy_cycles));
      if (dom_skip == 0) fail("the stream never became the dominant partition");
      if (mode == 1 && other_head == 0) fail("no line loaded from the head that the write port left");
      hit_pct = 70;
      ready_pct = 90;
      ar_pct = 80;
    end

    // a stream of single-line reads on 64 ids with half of all lines missing, a partition whose
    // misses stay out for 150 cycles and more, and a third partition that reads one line every 4
    // cycles: once the stream is dominant, a hit of the third partition waits at R for at most one
    // line of the stream
    begin
      bit [PA_W-1:0] a_page = page_addr(36'h1900, 1);
      bit [PA_W-1:0] b_page;
      bit [PA_W-1:0] c_page;
      bit [PA_W-PAGE_W-1:0] pn = 36'h1901;
      int a_part;
      int b_part;
      burst_c a_open[$];
      burst_c c_list[$];
      int a_beats[longint];
      int ahead_max = 0;
      int c_hits = 0;
      int c_beside_b = 0;
      int dom_cycles = 0;
      bit stream_done = 0;
      a_part = int'(a_page[PAGE_W+:PART_W]);
      do begin
        b_page = page_addr(pn, 1);
        pn++;
      end while (b_page[PAGE_W+:PART_W] == a_page[PAGE_W+:PART_W]);
      b_part = int'(b_page[PAGE_W+:PART_W]);
      do begin
        c_page = page_addr(pn, 1);
        pn++;
      end while (c_page[PAGE_W+:PART_W] == a_page[PAGE_W+:PART_W] ||
                 c_page[PAGE_W+:PART_W] == b_page[PAGE_W+:PART_W]);
      hit_pct = 50;
      miss_part = b_part;
      miss_extra = 150;
      rd_refuse_pct = 0;
      ready_pct = 100;
      rready_pct = 100;
      ar_pct = 100;
      ret_time.delete();
      ret_due.delete();
      fork
        begin
          stream_page(a_open, 640, a_page, 0);
          stream_done = 1;
        end
        begin
          repeat (60) @(posedge clk);
          for (int n = 0; n < 24; n++) begin
            burst_c bb = mk(8 + n % 8, b_page | PA_W'(n * 64), 0, 6, 1);
            send_read(bb);
            repeat (20) @(posedge clk);
          end
        end
        begin
          repeat (100) @(posedge clk);
          for (int n = 0; n < 48; n++) begin
            burst_c cc = mk(16 + n % 32, c_page | PA_W'(n * 64), 0, 6, 1);
            send_read(cc);
            c_list.push_back(cc);
            repeat (4) @(posedge clk);
          end
        end
        while (!stream_done || a_open.size() > 0) begin
          @(negedge clk);
          for (int k = a_open.size() - 1; k >= 0; k--)
          if (a_open[k].beat_ptr > a_open[k].len) a_open.delete(k);
          if (s_rvalid && s_rready && s_rid >= 64 && s_rid < 128) a_beats[cyc+1] = 1;
          if (dut.u_rob.dom_q && dut.u_rob.dom_part_q == PART_W'(a_part)) dom_cycles++;
          if (dut.u_rob.r_load && dut.u_rob.ent_part[dut.u_rob.r_load_idx] == c_page[PAGE_W+:PART_W] &&
              dut.u_rob.part_pend[b_part])
            c_beside_b++;
        end
      join
      wait_idle(5000);
      foreach (c_list[k]) begin
        bit [LA_W-1:0] la = c_list[k].beats[0].la;
        int ahead = 0;
        if (!ret_due.exists(la)) continue;
        c_hits++;
        for (longint t = ret_time[la] + 1; t < c_list[k].t_r; t++) if (a_beats.exists(t)) ahead++;
        if (ahead > ahead_max) ahead_max = ahead;
      end
      $display(
          "stream beside a waiting partition and single lines: lines of the stream ahead at r at most %0d over %0d hits, %0d of %0d single lines loaded while the misses were out, %0d cycles with the stream dominant",
          ahead_max, c_hits, c_beside_b, c_list.size(), dom_cycles);
      if (ahead_max > 1)
        fail($sformatf("a single-line read beside a waiting partition waited at r for %0d lines of the stream",
                       ahead_max));
      if (dom_cycles == 0) fail("the stream never became the dominant partition");
      if (c_beside_b * 2 < c_list.size()) fail("the waiting partition had no misses out for most single-line reads");
      miss_part = -1;
      miss_extra = 0;
    end

    // a stream of hits of one partition up to the top of its count, a pause, then a stream of
    // another partition with half of its lines missing and a single-line read of the first one
    // every 6 cycles: with no lines left, the first partition is no longer dominant, so its reads
    // wait at R for at most one line of the new stream, and the new stream becomes dominant
    begin
      bit [PA_W-1:0] a_page = page_addr(36'h1a00, 1);
      bit [PA_W-1:0] b_page;
      bit [PA_W-PAGE_W-1:0] pn = 36'h1a01;
      int a_part;
      int b_part;
      burst_c open_q[$];
      burst_c a_list[$];
      int b_beats[longint];
      int ahead_max = 0;
      int a_hits = 0;
      int a_dom = 0;
      int b_dom = 0;
      int count_max = 0;
      bit stream_done = 0;
      a_part = int'(a_page[PAGE_W+:PART_W]);
      do begin
        b_page = page_addr(pn, 1);
        pn++;
      end while (b_page[PAGE_W+:PART_W] == a_page[PAGE_W+:PART_W]);
      b_part = int'(b_page[PAGE_W+:PART_W]);
      hit_pct = 100;
      for (int n = 0; n < 320; n++) begin
        while (open_q.size() == 48) begin
          @(posedge clk);
          for (int k = open_q.size() - 1; k >= 0; k--)
          if (open_q[k].beat_ptr > open_q[k].len) open_q.delete(k);
        end
        b = mk(64 + n % 64, a_page | PA_W'((n % 64) * 64), 0, 6, 1);
        send_read(b);
        open_q.push_back(b);
        if (dut.u_rob.dom_part_q == PART_W'(a_part) && int'(dut.u_rob.dom_count_q) > count_max)
          count_max = int'(dut.u_rob.dom_count_q);
      end
      wait_idle(5000);
      open_q.delete();
      $display("stream alone: count of its partition reached %0d, after the pause dominant %0d",
               count_max, dut.u_rob.dom_q);
      if (count_max < 15) fail($sformatf("the lone stream reached a count of %0d only", count_max));
      if (dut.u_rob.dom_q) fail("a partition with no lines left is still dominant after the pause");
      hit_pct = 50;
      ret_time.delete();
      ret_due.delete();
      fork
        begin
          stream_page(open_q, 320, b_page, 0);
          stream_done = 1;
        end
        begin
          repeat (2) @(posedge clk);
          for (int n = 0; n < 40; n++) begin
            burst_c aa = mk(16 + n % 32, a_page | PA_W'((n % 64) * 64), 0, 6, 1);
            send_read(aa);
            a_list.push_back(aa);
            repeat (6) @(posedge clk);
          end
        end
        while (!stream_done || open_q.size() > 0) begin
          @(negedge clk);
          for (int k = open_q.size() - 1; k >= 0; k--)
          if (open_q[k].beat_ptr > open_q[k].len) open_q.delete(k);
          if (s_rvalid && s_rready && s_rid >= 64 && s_rid < 128) b_beats[cyc+1] = 1;
          if (dut.u_rob.dom_q && dut.u_rob.dom_part_q == PART_W'(a_part)) a_dom++;
          if (dut.u_rob.dom_q && dut.u_rob.dom_part_q == PART_W'(b_part)) b_dom++;
        end
      join
      wait_idle(5000);
      foreach (a_list[k]) begin
        bit [LA_W-1:0] la = a_list[k].beats[0].la;
        int ahead = 0;
        if (!ret_due.exists(la)) continue;
        a_hits++;
        for (longint t = ret_time[la] + 1; t < a_list[k].t_r; t++) if (b_beats.exists(t)) ahead++;
        if (ahead > ahead_max) ahead_max = ahead;
      end
      $display(
          "roles changed after a pause: lines of the new stream ahead at r at most %0d over %0d hits, old stream dominant %0d cycles, new stream %0d",
          ahead_max, a_hits, a_dom, b_dom);
      if (ahead_max > 1)
        fail($sformatf("a single-line read of the old stream waited at r for %0d lines of the new one", ahead_max));
      if (a_dom > 0) fail($sformatf("the old stream stayed dominant for %0d cycles beside the new one", a_dom));
      if (b_dom == 0) fail("the new stream never became the dominant partition");
      hit_pct = 70;
      ready_pct = 90;
      ar_pct = 80;
    end

    // two partitions in a quota wait, each with a 16-line burst whose next line is for pipe 0 and
    // with refused lines for pipe 1 that retry back to back, beside a single line of a third
    // partition for pipe 0: the retries do not take the held splits' turns toward pipe 0, so the
    // single line waits for at most 2 * PARTS + 1 turns of other partitions
    begin
      int last0 = int'(dut.u_rsplit.last_part_q[0]);
      int want_part[3];
      bit [PA_W-1:0] pages[3];
      bit [PA_W-1:0] to_pipe0[3][$];
      bit [PA_W-1:0] to_pipe1[2][$];
      bit [PA_W-PAGE_W-1:0] pn = 36'h3400;
      burst_c p_read;
      bit p_taken = 0;
      int ahead = 0;
      int rooms = 0;
      int waited = 0;
      int retries = 0;
      // both waiting partitions follow the last one served toward pipe 0 ahead of the third, so
      // that the one without two of the last three turns always ranks ahead of it
      for (int k = 0; k < 3; k++) want_part[k] = (last0 + 1 + k) % PARTS;
      for (int k = 0; k < 3; k++) begin
        do begin
          pages[k] = page_addr(pn, 1);
          pn++;
        end while (int'(pages[k][PAGE_W+:PART_W]) != want_part[k]);
        for (int l = 0; l < 48; l++) begin
          bit [PA_W-1:0] a = pages[k] | PA_W'(l * 64);
          if (set_of(a[PA_W-1:OFF_W]) [0]) begin
            if (k < 2) to_pipe1[k].push_back(a);
          end else to_pipe0[k].push_back(a);
        end
      end
      hit_pct = 100;
      rd_refuse_pct = 0;
      ready_pct = 100;
      rready_pct = 100;
      ar_pct = 100;
      evt_pct = 100;
      stuck_parts = '0;
      stuck_parts[want_part[0]] = 1'b1;
      stuck_parts[want_part[1]] = 1'b1;
      stuck_quota = 0;

      // the retry pick goes round the reorder buffer by index, and the first line takes the
      // preallocated entry, so a read of the third partition is made first until that entry is 0
      for (int n = 0; n < 3 && dut.u_rob.pre_idx_q != '0; n++) begin
        send_read(mk(103, to_pipe0[2][1], 0, 6, 1));
        wait_idle(500);
      end
      if (dut.u_rob.pre_idx_q != '0) fail("the preallocated reorder entry did not come back to 0");

      // refused lines for pipe 1, spaced so that their reorder entries alternate between the two
      // partitions and the retry register is loaded with each partition in turn
      for (int n = 0; n < 10; n++)
        for (int k = 0; k < 2; k++) begin
          send_read(mk(80 + k * 10 + n, to_pipe1[k][n], 0, 6, 1));
          repeat (4) @(posedge clk);
        end
      repeat (40) @(posedge clk);

      // their next refusals are on the quota, which starts the wait of both partitions
      stuck_quota = 1;
      for (int n = 0; n < 100 && !(axs_quota_wait[want_part[0]] && axs_quota_wait[want_part[1]]); n++)
        @(posedge clk);
      if (!(axs_quota_wait[want_part[0]] && axs_quota_wait[want_part[1]]))
        fail("the partitions with refused lines never started their quota wait");

      for (int k = 0; k < 2; k++) send_read(mk(100 + k, to_pipe0[k][0], 15, 6, 1));
      p_read = mk(102, to_pipe0[2][0], 0, 6, 1);
      send_read(p_read);
      while (!p_taken && waited < 400) begin
        bit cand;
        @(negedge clk);
        cand = 0;
        for (int s = 0; s < SPLIT_BURSTS; s++)
        if (dut.u_rsplit.slot_head[s] && int'(dut.u_rsplit.slot_part[s]) == want_part[2]) cand = 1;
        if (cand) waited++;
        if (dut.u_rsplit.retry_fire) retries++;
        if (cand && dut.u_rsplit.pipe_room[0]) begin
          rooms++;
          if (dut.u_rsplit.rd_accept && !dut.u_rsplit.retry_go &&
              int'(dut.u_rsplit.new_part) == want_part[2])
            p_taken = 1;
          else if (dut.u_rsplit.retry_fire || (dut.u_rsplit.split_take && !dut.u_rsplit.sel_err)) ahead++;
        end
      end
      $display("line beside retries of two waiting partitions: %s after %0d turns of others in %0d rooms, %0d retries meanwhile",
               p_taken ? "taken" : "not taken", ahead, rooms, retries);
      if (!p_taken) fail($sformatf("the line of the third partition was not taken in %0d cycles", waited));
      if (ahead > 2 * PARTS + 1)
        fail($sformatf("the line of the third partition waited for %0d turns of others", ahead));
      if (retries == 0) fail("no retry of the waiting partitions went while the line waited");

      stuck_parts = '0;
      stuck_quota = 0;
      wait_idle(20000);
      evt_pct = 5;
      hit_pct = 70;
      ready_pct = 90;
      ar_pct = 80;
    end

    // read back everything written
    err_mode = 0;
    rd_refuse_pct = 10;
    for (int i = 0; i < 3; i++)
      for (int l = 0; l < 64; l += 16) begin
        b = mk(l % IDS, wr_pages[i] | PA_W'(l * 64), 15, 6, 1);
        send_read(b);
      end
    wait_idle(20000);

    foreach (exp_w[la])
      if (exp_w[la].size() != 0)
        fail($sformatf("line %0h: %0d writes never committed", la, exp_w[la].size()));
    $display(
        "%0d bursts, %0d r beats, %0d read and %0d write line requests, %0d refused, %0d pending, %0d cycles",
        n_bursts, n_beats, n_rd_req, n_wr_req, n_refuse, n_pend, cyc);
    $display("new lines ahead of a waiting retry: at most %0d of its partition and %0d of others in a row",
             retry_passed_max, retry_others_max);
    $display("returns: %0d taken, %0d offered while at most one was held, %0d cycles with both, at most %0d held",
             ret_taken, ret_chances, ret_both, ret_held_max);
    if (ret_held != 0) fail($sformatf("%0d returns never written", ret_held));
    if (ret_both == 0 || ret_held_max < 2) fail("the return buffers never filled");
    if (retry_passed_max == 0) fail("no new line went ahead of a waiting retry");
    $display("mshr wakes: %0d of several partitions, %0d retries after a refusal on MSHR_MAX", n_multi_wake,
             n_quota_retry);
    if (n_multi_wake == 0) fail("no mshr wake of several partitions at once");
    if (n_quota_retry == 0) fail("no retry after a refusal on MSHR_MAX");
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1);
    end
    $finish;
  endtask

endmodule
