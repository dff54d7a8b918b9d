package fl_ref_pkg;
  import fl_mem_init_pkg::*;

  `include "fl_defs.vh"

  typedef bit [47:0] la_t;
  typedef bit [511:0] line_t;
  typedef bit [63:0] strb_t;

  localparam bit [1:0] R_OKAY = 2'd0;
  localparam bit [1:0] R_EXOKAY = 2'd1;
  localparam bit [1:0] R_SLVERR = 2'd2;
  localparam bit [1:0] R_DECERR = 2'd3;

  // a register write reaches every commit this many cycles after the transfer
  localparam int REG_WINDOW = 4;
  // monitor skew allowed on top of the specified windows
  localparam int SLACK = 2;
  localparam int MAX_HYPS = 16;

  // monitor event kinds, processed in this order within one cycle
  localparam int EV_RESET = 0;
  localparam int EV_MEM_AR = 1;
  localparam int EV_MEM_R = 2;
  localparam int EV_MEM_AW = 3;
  localparam int EV_MEM_B = 4;
  localparam int EV_COMMIT = 5;
  localparam int EV_TAG = 6;
  localparam int EV_THR = 7;
  localparam int EV_KINDS = 8;

  // tag event flags
  localparam int TE_HIT = 0;
  localparam int TE_MISS = 1;
  localparam int TE_PF_ISSUE = 2;
  localparam int TE_PF_USED = 3;
  localparam int TE_ALLOC = 4;
  localparam int TE_EVICT = 5;
  localparam int TE_VTOUCHED = 6;
  localparam int TE_VUNUSED = 7;
  localparam int TE_RETAIN = 8;
  localparam int TE_LFSR = 9;
  localparam int TE_N = 10;

  // error log codes
  localparam int LOG_TAG_CE = 0;
  localparam int LOG_TAG_UE = 1;
  localparam int LOG_DATA_CE = 2;
  localparam int LOG_DATA_UE = 3;
  localparam int LOG_POISON_WB = 4;
  localparam int LOG_MEM_WRITE = 5;
  localparam int LOG_RSTATE = 6;
  localparam int LOG_FILL = 7;

  // INT_STATUS bits
  localparam int INT_CE = 0;
  localparam int INT_UE = 1;
  localparam int INT_FILL = 2;
  localparam int INT_WRITE = 3;
  localparam int INT_POISON = 4;
  localparam int INT_MAINT = 5;
  localparam int INT_MISROUTE = 6;

  // cycles between an error's commit or memory handshake and its log entry
  localparam int LOG_SKEW = 24;

  // poisoned-address queue depth
  localparam int PQ_DEPTH = 8;

  // kinds of scrub finds
  localparam int SCRUB_TAG_CE = 0;
  localparam int SCRUB_TAG_UE = 1;
  localparam int SCRUB_DATA_CE = 2;
  localparam int SCRUB_DATA_UE = 3;
  localparam int SCRUB_KINDS = 4;

  typedef struct {
    int kind;
    longint cycle;
    int slice;
    int pipe;
    int src;
    int out;
    la_t addr;
    int set;
    int part;
    int way;
    bit vvalid;
    la_t vaddr;
    int vpart;
    bit vdirty;
    bit [15:0] busy;
    bit retained;
    int mop;
    bit [1:0] resp;
    bit rst;
    int level;
    int raw;
    int avg;
    int max;
    bit phase;
    bit [15:0] flags;
  } fl_mon_ev;

  typedef struct {
    bit [15:0] ways;
    int mshr_max;
    int pf_n;
    int pf_p;
    int quota;
    int mode;
    int policy;
    int level;
    bit near;
    int interval;
    int drop;
    int phase;
    int thresh;
    int wb_max;
  } part_cfg_t;

  typedef struct {
    int victim;
    bit [31:0] h;
    int variant;
  } pred_t;

  typedef class fl_ref_model;

  fl_ref_model active;
  fl_mon_ev inbox[$];
  bit monitors_running;
  time last_drain;
  int slice_paths[string];

  function automatic string outcome_name(int o);
    case (o)
      MOUT_HIT: return "HIT";
      MOUT_ALLOC: return "ALLOC";
      MOUT_NOALLOC: return "NOALLOC";
      MOUT_MERGE: return "MERGE";
      MOUT_REFUSE: return "REFUSE";
      MOUT_ERROR: return "ERROR";
      MOUT_DROP: return "DROP";
      MOUT_MAINT: return "MAINT";
      MOUT_FULLWRITE: return "FULLWRITE";
      default: return $sformatf("outcome%0d", o);
    endcase
  endfunction

  function automatic string source_name(int s);
    case (s)
      MSRC_READ: return "read";
      MSRC_WRITE: return "write";
      MSRC_PREFETCH: return "prefetch";
      MSRC_MAINT: return "maint";
      MSRC_FILLUPD: return "fill-update";
      default: return $sformatf("source%0d", s);
    endcase
  endfunction

  function automatic int severity(bit [1:0] r);
    return (r == R_DECERR) ? 2 : (r == R_SLVERR) ? 1 : 0;
  endfunction

  function automatic bit [15:0] lfsr_next(bit [15:0] s);
    return {s[14:0], s[15] ^ s[13] ^ s[12] ^ s[10]};
  endfunction

  // slice numbers of monitor instances: fl_slice registers its path with its
  // SLICE parameter, and a monitor takes the longest registered prefix of its
  // own path; without one, the first index in brackets, else 0
  function automatic void register_slice(string path, int slice);
    slice_paths[path] = slice;
  endfunction

  function automatic int slice_of_path(string path);
    int best = -1;
    int best_len = -1;
    foreach (slice_paths[k]) begin
      int n = k.len();
      if (n > best_len && path.len() > n && path.substr(0, n - 1) == k && path[n] == ".") begin
        best = slice_paths[k];
        best_len = n;
      end
    end
    if (best >= 0) return best;
    for (int i = 0; i < path.len(); i++)
    if (path[i] == "[") begin
      int v = 0;
      int j = i + 1;
      while (j < path.len() && path[j] >= "0" && path[j] <= "9") begin
        v = v * 10 + (path[j] - "0");
        j++;
      end
      if (j < path.len() && path[j] == "]" && j > i + 1) return v;
    end
    return 0;
  endfunction

  function automatic void post(fl_mon_ev e);
    inbox.push_back(e);
  endfunction

  // called by every monitor at the falling edge, so all samples of a rising
  // edge are in the inbox before any of them is processed
  function automatic void drain();
    fl_mon_ev q[$];
    monitors_running = 1;
    last_drain = $time;
    q = inbox;
    inbox.delete();
    if (active == null) return;
    for (int k = 0; k < EV_KINDS; k++) foreach (q[i]) if (q[i].kind == k) active.process(q[i]);
    active.apply_held_errors();
  endfunction

  class fl_ref_cfg;
    int build;
    int slices;
    int sets;
    int ways;
    int pa_w;
    int la_w;
    int set_w;
    int slice_bits;
    int parts;
    int mshrs;
    int wbbs;
    int mwrs;

    function new(int build);
      this.build = build;
      case (build)
        0: begin
          slices = 8;
          sets   = 2048;
          ways   = 16;
          pa_w   = 48;
          parts  = 16;
          mshrs  = 96;
          wbbs   = 16;
          mwrs   = 32;
        end
        1: begin
          slices = 2;
          sets   = 1024;
          ways   = 8;
          pa_w   = 48;
          parts  = 4;
          mshrs  = 24;
          wbbs   = 16;
          mwrs   = 32;
        end
        default: begin
          slices = 1;
          sets   = 4;
          ways   = 2;
          pa_w   = 16;
          parts  = 2;
          mshrs  = 4;
          wbbs   = 2;
          mwrs   = 2;
        end
      endcase
      la_w = pa_w - 6;
      set_w = $clog2(sets);
      slice_bits = $clog2(slices);
    endfunction

    function la_t la_mask();
      return (la_t'(1) << la_w) - 1;
    endfunction

    function int slice_of(la_t la);
      la_t page = (la & la_mask()) >> 6;
      int  s = 0;
      if (slices == 1) return 0;
      while (page != 0) begin
        s ^= int'(page & ((la_t'(1) << slice_bits) - 1));
        page >>= slice_bits;
      end
      return s;
    endfunction

    function int set_of(la_t la);
      la_t a = la & la_mask();
      int  s = int'(a & (sets - 1));
      la_t t = a >> set_w;
      while (t != 0) begin
        s ^= int'(t & (sets - 1));
        t >>= set_w;
      end
      return s;
    endfunction

    function int interval_floor();
      return 64 * parts;
    endfunction
  endclass

  // one change of a line's value, in commit order
  class fl_ver;
    line_t data;
    strb_t strb;
    bit unknown;
    bit cancelled;
    bit pinned;
  endclass

  // a miss waiting for its fill, allocating or not
  class fl_miss;
    int slice;
    la_t la;
    int way;
    bit prefetch;
    longint commit_cycle;
    bit maybe_wbb;
    // poisoned words of the full buffer entry the miss may take, a full-line
    // write merged since, and the reads waiting on it
    bit [7:0] wbb_poison;
    bit full_merged;
    int reads;
    bit ar_seen;
    bit r_seen;
    longint r_cycle;
    // 0 waiting, 1 data returned, 2 failed
    int status;
    bit [1:0] fail_resp;
    bit resp_known;
    bit complete;
    fl_ver vers[$];
  endclass

  // a read line request as the testbench issued it, and its answer
  class fl_rreq;
    int part;
    int burst;
    int index;
    longint seq;
    bit answered;
    line_t data;
    bit [1:0] resp;
    // netlist only: the versions the answer may show
    longint oldest;
    longint newest;
  endclass

  // a committed read line request, which belongs to one issued request of its partition
  class fl_rexp;
    int part;
    longint seq;
    longint ver;
    // 0 data at ver, 1 SLVERR, 2 as the miss ends
    int kind;
    fl_miss miss;
    bit after_full;
    longint cycle;
  endclass

  class fl_wreq;
    int slice;
    int part;
    int burst;
    int index;
    line_t data;
    strb_t strb;
    int kind;
    fl_miss miss;
    longint ver;
  endclass

  // a memory write the model expects, with exact or with minimum strobes
  class fl_wb_exp;
    line_t data;
    strb_t unknown;
    strb_t strb;
    bit exact;
    bit [7:0] poison;
    longint cycle;
    string cause;
  endclass

  // one error log record, which may be uncertain
  class fl_err_rec;
    longint cycle;
    int code;
    int set;
    bit [15:0] ways;
    la_t addr;
    bit certain;
  endclass

  class fl_line;
    la_t la;
    line_t base;
    strb_t base_unknown;
    longint base_ver;
    fl_ver vers[$];
    fl_rreq rd_req[$];
    fl_rexp rd_done[$];
    fl_wreq wr_pend[$];
    fl_wreq wr_done[$];
    fl_miss miss;
    int wb_pushed;
    int wb_sent;
    fl_wb_exp wb_exp[$];
    // netlist only: the newest version whose B has been seen, and that of the last memory write
    longint visible;
    longint mem_ver;

    function new(la_t la);
      this.la = la;
      base = fl_mem_init_line(la);
    endfunction

    function longint head();
      return base_ver + vers.size();
    endfunction

    function fl_ver add(line_t d, strb_t s, bit unknown);
      fl_ver v = new;
      v.data = d;
      v.strb = s;
      v.unknown = unknown;
      // fold before the push, because a write merged into a fill is pinned only after it is added
      compact();
      vers.push_back(v);
      return v;
    endfunction

    function void value_at(longint ver, output line_t d, output strb_t unknown);
      int n = int'(ver - base_ver);
      d = base;
      unknown = base_unknown;
      if (n > vers.size()) n = vers.size();
      for (int i = 0; i < n; i++) begin
        fl_ver v;
        v = vers[i];
        if (v.cancelled) continue;
        for (int b = 0; b < 64; b++)
        if (v.strb[b]) begin
          d[b*8+:8]  = v.data[b*8+:8];
          unknown[b] = v.unknown;
        end
      end
    endfunction

    // fold old changes into the base once no read and no open miss needs them
    function void compact();
      longint lim;
      if (vers.size() < 32) return;
      lim = head();
      foreach (rd_done[i]) if (rd_done[i].ver < lim) lim = rd_done[i].ver;
`ifdef FL_NETLIST
      if (visible < lim) lim = visible;
      if (mem_ver < lim) lim = mem_ver;
`endif
      while (base_ver < lim && vers.size() > 0 && !vers[0].pinned) begin
        fl_ver v = vers.pop_front();
        if (!v.cancelled)
          for (int b = 0; b < 64; b++)
          if (v.strb[b]) begin
            base[b*8+:8] = v.data[b*8+:8];
            base_unknown[b] = v.unknown;
          end
        base_ver++;
      end
    endfunction
  endclass

  class fl_set;
    int ways;
    bit valid[];
    la_t la[];
    bit dirty[];
    bit dirty_unknown[];
    int owner[];
    bit retained[];
    bit accessed[];
    bit prefetched[];
    bit lost[];
    bit [7:0] poison[];
    bit [7:0] ce_words[];
    bit [7:0] ce_maybe[];
    bit [15:0] tag_ce;
    bit [15:0] lost_logged;
    bit rstate_bad;
    fl_miss fill[];
    longint born[];
    // candidate RRPV vectors, two bits per way
    bit [31:0] rrpv[$];

    function new(int ways);
      this.ways = ways;
      valid = new[ways];
      la = new[ways];
      dirty = new[ways];
      dirty_unknown = new[ways];
      owner = new[ways];
      retained = new[ways];
      accessed = new[ways];
      prefetched = new[ways];
      lost = new[ways];
      poison = new[ways];
      ce_words = new[ways];
      ce_maybe = new[ways];
      fill = new[ways];
      born = new[ways];
      rrpv.push_back('1);
    endfunction

    function int find(la_t a);
      for (int w = 0; w < ways; w++) if (valid[w] && !lost[w] && la[w] == a) return w;
      return -1;
    endfunction

    function bit any_lost();
      for (int w = 0; w < ways; w++) if (lost[w]) return 1;
      return 0;
    endfunction

    function bit [15:0] lost_mask();
      bit [15:0] m = 0;
      for (int w = 0; w < ways; w++) m[w] = lost[w];
      return m;
    endfunction

    function void clear_data_errors(int w);
      poison[w] = 0;
      ce_words[w] = 0;
      ce_maybe[w] = 0;
    endfunction

    function void set_rrpv(int w, int v);
      foreach (rrpv[i]) rrpv[i][2*w+:2] = 2'(v);
      unique_hyps();
    endfunction

    function void unique_hyps();
      bit [31:0] u[$];
      foreach (rrpv[i]) begin
        bit seen = 0;
        foreach (u[j]) if (u[j] == rrpv[i]) seen = 1;
        if (!seen && u.size() < MAX_HYPS) u.push_back(rrpv[i]);
      end
      rrpv = u;
    endfunction

    function string rrpv_str();
      string s = "";
      foreach (rrpv[i]) begin
        s = {s, (i == 0) ? "" : " | "};
        for (int w = 0; w < ways; w++) s = {s, $sformatf("%0d", rrpv[i][2*w+:2])};
      end
      return s;
    endfunction
  endclass

  class fl_lfsr;
    bit [15:0] state[$];
    bit from_seed[$];
    bit [15:0] seed;
    longint deadline;

    function void load(bit [15:0] s);
      state.delete();
      from_seed.delete();
      state.push_back(s);
      from_seed.push_back(1);
      deadline = 0;
    endfunction

    function void add(bit [15:0] s, bit fs);
      foreach (state[i])
      if (state[i] == s) begin
        from_seed[i] |= fs;
        return;
      end
      if (state.size() < MAX_HYPS) begin
        state.push_back(s);
        from_seed.push_back(fs);
      end
    endfunction

    // drop histories that never took a seed written more than the register window ago
    function void settle(longint cycle);
      bit [15:0] s[$];
      bit f[$];
      bit any = 0;
      if (deadline == 0 || cycle < deadline) return;
      foreach (from_seed[i]) any |= from_seed[i];
      if (any)
        foreach (state[i])
        if (from_seed[i]) begin
          s.push_back(state[i]);
          f.push_back(1);
        end
      if (any) begin
        state = s;
        from_seed = f;
      end
      deadline = 0;
    endfunction
  endclass

  class fl_thr_state;
    int cnt[5];
    int maybe[5];
    longint loose_until;
    int level;
    int prev;
    int max;
    int raw;
    bit raw_known;
    int closes;
    int phases;
    longint last_close;
    // events in the window of a restart or a new INTERVAL make the close points
    // free, so the state is unknown until a restart with a quiet window
    bit unsync;
    // a restart keeps the count of closes, so each such window widens it by one
    // either way until reset, because the design may close the old interval in
    // the window or, lagging the model by the window's events, miss a close later
    int close_doubt;
    longint doubt_window;
  endclass

  class fl_thr_exp;
    int part;
    int policy;
    int level;
    int raw;
    int avg;
    int prev;
    int max;
    bit phase;
    longint cycle;
    bit loose;
  endclass

  // one entry of a slice's stream table
  class fl_stream;
    bit valid;
    la_t page;
    int part;
    int next;
    int target;
    longint stamp;
  endclass

  // prefetch bookkeeping of one page in quiet mode: owed lines must be
  // allocated by the stream, optional ones may be
  class fl_pf_page;
    int slice;
    la_t page;
    bit [63:0] seen;
    bit [63:0] owed;
    bit [63:0] optional;
    bit [63:0] delivered;
    bit [63:0] by_demand;
    bit [63:0] observed;
    bit [63:0] dropped;
    bit [63:0] lost;
  endclass

  typedef struct {
    int slice;
    la_t la;
    int set;
    int way;
    int part;
    bit prefetch;
    bit vvalid;
    int vpart;
    longint cycle;
  } alloc_rec_t;

  typedef struct {
    longint cycle;
    int slice;
    int pipe;
    la_t addr;
    int out;
    longint window;
    bit drop_due;
    bit can_alloc;
  } token_probe_t;

  class fl_ref_model;
    fl_ref_cfg cfg;
    int n_errors;
    int max_messages = 40;
    bit check_tag_events = 1;

    // line state and values
    fl_set sets[int];
    fl_line lines[la_t];

    // registers
    bit [31:0] preg[][8];
    // value before the last write and the end of its window, per register
    bit [31:0] preg_old[][8];
    longint preg_reg_deadline[][8];
    longint preg_deadline[];
    bit [31:0] seed_reg;
    bit [31:0] maint_lo;
    bit [31:0] maint_hi;
    bit [31:0] maint_size;

    // maintenance in progress
    bit maint_active;
    bit [3:0] maint_op;
    int maint_part;
    int maint_way;
    int maint_set;
    la_t maint_first;
    la_t maint_end;
    longint maint_start;

    // per slice
    fl_lfsr lfsr[][2];
    fl_thr_state thr[][];
    fl_thr_exp thr_exp[][$];
    int thr_discard[][];
    longint thr_cycle[];
    longint stat[][][6];
    int occupancy[][];
    longint occ_cycle[];
    longint tok_anchor[][];
    longint tok_window[][];
    int tok_count[][];
    longint model_ev[][TE_N];
    longint model_ev_maybe[][TE_N];
    longint mon_ev[][TE_N];
    longint model_ev_part[][][TE_N];
    longint mon_ev_part[][][TE_N];

    // run state
    longint now;
    bit in_reset;
    longint release_cycle;
    longint commits;
    longint refusals;
    longint mem_events;
    longint thr_checked;
    longint thr_unsynced;
    longint reads_checked;
    longint read_seq;
    longint ambiguous_victims;
    int part_scratch[$];
    part_cfg_t variants[$];

    // quiet-traffic prefetch prediction
    bit pf_quiet;
    fl_stream streams[][];
    longint pf_stamp;
    fl_pf_page pf_pages[la_t];
    int pf_pre_way;
    bit pf_pre_prefetched;

    // allocation and commit records, kept when a test asks for them
    bit log_allocs;
    alloc_rec_t alloc_log[$];
    bit log_commits;
    fl_mon_ev commit_log[$];

    // probes of the partition a test names, judged against its exact token count
    int token_part = -1;
    token_probe_t token_log[$];
    longint token_allocs;
    longint token_back;
    longint token_dropped;
    longint token_over;
    longint token_back_with_token;
    longint token_drop_with_token;
    longint token_drop_dry;
    longint token_windows;
    longint token_windows_both;
    longint token_contested;
    longint token_first_offset = -1;
    longint token_last_offset = -1;

    // memory contents for lines the model has not seen yet, after a reset
    line_t preset[la_t];
    longint mem_writes_checked;

    // counts that a STAT_CLEAR still in flight may have removed
    longint stat_maybe[][][6];
    longint stat_loose_until;

    // error log, poisoned-address queue and interrupts
    longint err_ce_lo[];
    longint err_ce_hi[];
    longint err_ue_lo[];
    longint err_ue_hi[];
    fl_err_rec err_recs[][$];
    int err_over_base[];
    la_t pq[][$];
    bit pq_over[];
    int int_lo[7];
    int int_hi[7];
    longint int_last[7];
    bit [6:0] int_enable;
    // MAINT_DONE: 0 clear, 1 set once the running operation ends, 2 set
    int maint_int;
    bit maint_running;
    bit [31:0] scrub_reg;

    // scrub steps, their finds by kind, and the finds made while a command ran
    longint scrub_steps;
    longint poison_takeovers;
    longint scrub_finds[SCRUB_KINDS];
    longint scrub_finds_maint[SCRUB_KINDS];
    int scrub_last[][2];
    bit scrub_since_reset;
    // replacement-state parity errors applied at a commit, and those applied at a scrub step
    longint rstate_resets;
    longint rstate_scrub_resets;

    function new(int build);
      cfg = new(build);
      preg = new[cfg.parts];
      preg_old = new[cfg.parts];
      preg_reg_deadline = new[cfg.parts];
      preg_deadline = new[cfg.parts];
      lfsr = new[cfg.slices];
      thr = new[cfg.slices];
      thr_exp = new[cfg.slices];
      thr_discard = new[cfg.slices];
      thr_cycle = new[cfg.slices];
      stat = new[cfg.slices];
      occupancy = new[cfg.slices];
      occ_cycle = new[cfg.slices];
      tok_anchor = new[cfg.slices];
      tok_window = new[cfg.slices];
      tok_count = new[cfg.slices];
      model_ev = new[cfg.slices];
      model_ev_maybe = new[cfg.slices];
      mon_ev = new[cfg.slices];
      model_ev_part = new[cfg.slices];
      mon_ev_part = new[cfg.slices];
      stat_maybe = new[cfg.slices];
      err_ce_lo = new[cfg.slices];
      err_ce_hi = new[cfg.slices];
      err_ue_lo = new[cfg.slices];
      err_ue_hi = new[cfg.slices];
      err_recs = new[cfg.slices];
      err_over_base = new[cfg.slices];
      pq = new[cfg.slices];
      pq_over = new[cfg.slices];
      scrub_last = new[cfg.slices];
      for (int s = 0; s < cfg.slices; s++) stat_maybe[s] = new[cfg.parts];
      for (int s = 0; s < cfg.slices; s++) begin
        lfsr[s][0] = new;
        lfsr[s][1] = new;
        thr[s] = new[cfg.parts];
        for (int p = 0; p < cfg.parts; p++) thr[s][p] = new;
        thr_discard[s] = new[cfg.parts];
        stat[s] = new[cfg.parts];
        occupancy[s] = new[cfg.parts];
        tok_anchor[s] = new[cfg.parts];
        tok_window[s] = new[cfg.parts];
        tok_count[s] = new[cfg.parts];
        model_ev_part[s] = new[cfg.parts];
        mon_ev_part[s] = new[cfg.parts];
      end
      streams = new[cfg.slices];
      for (int s = 0; s < cfg.slices; s++) begin
        streams[s] = new[(cfg.build == 2) ? 2 : 32];
        for (int k = 0; k < streams[s].size(); k++) streams[s][k] = new;
      end
      reset_state();
      active = this;
    endfunction

    // messages

    function void error(string msg);
      n_errors++;
      if (n_errors <= max_messages) $display("[model] ERROR %s", msg);
      else if (n_errors == max_messages + 1 && max_messages > 0) $display("[model] ERROR further messages suppressed");
    endfunction

    function string where(fl_mon_ev e);
      return $sformatf(
          "slice %0d pipe %0d cycle %0d %s line 0x%0h part %0d",
          e.slice,
          e.pipe,
          e.cycle,
          source_name(
              e.src
          ),
          e.addr,
          e.part
      );
    endfunction

    function int errors();
      return n_errors;
    endfunction

    // registers

    function void reset_regs();
      for (int p = 0; p < cfg.parts; p++) begin
        preg[p][0] = (cfg.ways == 16) ? 32'hFFFF : (32'd1 << cfg.ways) - 1;
        preg[p][1] = cfg.mshrs;
        preg[p][2] = {16'd64, 16'd64};
        preg[p][3] = 0;
        preg[p][4] = 32'h30;
        preg[p][5] = {1'b0, 7'd5, 1'b0, 7'd25, 16'd2048};
        preg[p][6] = 80;
        preg[p][7] = cfg.wbbs + cfg.mwrs;
        preg_old[p] = preg[p];
        preg_reg_deadline[p] = '{default: 0};
        preg_deadline[p] = 0;
      end
      seed_reg = 32'h1D2B_ACE1;
      maint_lo = 0;
      maint_hi = 0;
      maint_size = 0;
      maint_active = 0;
      scrub_reg = 0;
    endfunction

    function part_cfg_t decode(bit [31:0] r[8]);
      part_cfg_t c;
      c.ways = r[0][15:0] & ((cfg.ways == 16) ? 16'hFFFF : 16'((1 << cfg.ways) - 1));
      c.mshr_max = (r[1][6:0] == 0) ? 1 : (r[1][6:0] > cfg.mshrs) ? cfg.mshrs : int'(r[1][6:0]);
      c.pf_n = r[2][7:0];
      c.pf_p = (r[2][31:16] == 0) ? 1 : int'(r[2][31:16]);
      c.quota = (r[3][1:0] == 3) ? 2 : int'(r[3][1:0]);
      c.mode = (r[3][5:4] == 3) ? 2 : int'(r[3][5:4]);
      c.policy = (r[4][1:0] == 3) ? 1 : int'(r[4][1:0]);
      c.level = (r[4][6:4] > 5) ? 5 : int'(r[4][6:4]);
      c.near = r[4][8];
      c.interval = r[5][15:0];
      c.drop = (r[5][22:16] > 100) ? 100 : int'(r[5][22:16]);
      c.phase = (r[5][30:24] > 100) ? 100 : int'(r[5][30:24]);
      c.thresh = (r[6][6:0] > 100) ? 100 : int'(r[6][6:0]);
      c.wb_max = (r[7][5:0] == 0) ? 1 : int'(r[7][5:0]);
      return c;
    endfunction

    function part_cfg_t pcfg(int p);
      return decode(preg[p]);
    endfunction

    // the register values a commit at this cycle may have seen
    function void part_variants(int p, longint cycle);
      variants.delete();
      variants.push_back(decode(preg[p]));
      if (cycle < preg_deadline[p]) begin
        // every mix of old and new values of the registers still in their window
        int open[$];
        for (int r = 0; r < 8; r++) if (cycle < preg_reg_deadline[p][r]) open.push_back(r);
        for (int mix = 1; mix < (1 << open.size()); mix++) begin
          bit [31:0] regs[8] = preg[p];
          foreach (open[i]) if (mix[i]) regs[open[i]] = preg_old[p][open[i]];
          variants.push_back(decode(regs));
        end
      end
    endfunction

    // at is the cycle of the transfer, so windows start there even when no
    // monitor event has moved the model's time for a while
    function void apb_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF, bit err = 0, longint at = -1);
      bit [31:0] m = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
      bit [15:0] a = addr & 16'hFFFC;
      if (at > now) now = at;
      if (err) return;
      if (a >= 16'h1000 && a < 16'h8000) begin
        int p = (a - 16'h1000) >> 8;
        int r = (a & 16'hFF) >> 2;
        part_cfg_t cfg_new;
        bit [31:0] old_pf;
        if (p >= cfg.parts || r >= 8) return;
        old_pf = preg[p][4];
        if (now >= preg_reg_deadline[p][r]) preg_old[p][r] = preg[p][r];
        preg[p][r] = (preg[p][r] & ~m) | (data & m);
        preg_reg_deadline[p][r] = now + 1 + REG_WINDOW + SLACK;
        preg_deadline[p] = preg_reg_deadline[p][r];
        cfg_new = pcfg(p);
        // the POLICY and LEVEL fields as written, so 7 over 6 restarts too
        if (r == 4 && (preg[p][4][1:0] != old_pf[1:0] || preg[p][4][6:4] != old_pf[6:4])) thr_restart(p);
        // a lower INTERVAL that the count already reaches closes at once, some
        // time in the register window
        if (r == 5)
          for (int s = 0; s < cfg.slices; s++) begin
            int limit = (cfg_new.interval > cfg.interval_floor()) ? cfg_new.interval : cfg.interval_floor();
            if (thr[s][p].cnt[0] >= limit) begin
              thr_close(s, p, now + 1 + REG_WINDOW);
              thr[s][p].loose_until = now + 1 + REG_WINDOW + SLACK;
            end
          end
        if (r == 2)
          for (int s = 0; s < cfg.slices; s++) begin
            tok_anchor[s][p] = now + 2;
            tok_window[s][p] = -1;
            tok_count[s][p]  = 0;
          end
        return;
      end
      if (a >= 16'h8000) begin
        int s = (a - 16'h8000) >> 12;
        bit [31:0] c = data & m;
        if (s >= cfg.slices) return;
        case (a & 16'h0FFF)
          16'h014: begin
            if (c[0]) begin
              fl_err_rec keep[$];
              for (int i = 0; i < err_recs[s].size(); i++)
              if (now - err_recs[s][i].cycle <= LOG_SKEW) begin
                err_recs[s][i].certain = 0;
                keep.push_back(err_recs[s][i]);
              end
              err_recs[s] = keep;
              err_over_base[s] = 0;
            end else if (c[1]) err_over_base[s] = err_recs[s].size();
          end
          16'h028: if (c[8]) pq_over[s] = 0;
          default: ;
        endcase
        return;
      end
      case (a)
        16'h010: if (data[0] && strb[0]) clear_stats();
        16'h020: if (strb[0]) start_maint(data & m);
        16'h040:
        for (int b = 0; b < 7; b++)
        if (data[b] && strb[0]) begin
          int_lo[b] = 0;
          int_hi[b] = (now - int_last[b] <= LOG_SKEW) ? 1 : 0;
          if (b == INT_MAINT) maint_int = maint_running ? 1 : 0;
        end
        16'h044: if (strb[0]) int_enable = data[6:0];
        16'h050: begin
          scrub_reg = ((scrub_reg & ~m) | (data & m)) & 32'hFF_FFFF;
          foreach (scrub_last[s]) scrub_last[s] = '{-1, -1};
          if (scrub_reg != 0) scrub_since_reset = 1;
        end
        16'h024: maint_lo = (maint_lo & ~m) | (data & m);
        16'h028: maint_hi = (maint_hi & ~m) | (data & m);
        16'h02C: maint_size = (maint_size & ~m) | (data & m);
        16'h058: begin
          seed_reg = (seed_reg & ~m) | (data & m);
          for (int s = 0; s < cfg.slices; s++)
          for (int pp = 0; pp < 2; pp++) begin
            bit [15:0] sd = pp ? seed_reg[31:16] : seed_reg[15:0];
            fl_lfsr lf = lfsr[s][pp];
            if (sd == 0) sd = 16'h0001;
            for (int i = 0; i < lf.from_seed.size(); i++) lf.from_seed[i] = 0;
            lf.seed = sd;
            lf.add(sd, 1);
            lf.deadline = now + 1 + REG_WINDOW + SLACK;
          end
        end
        default: ;
      endcase
    endfunction

    // commits in the register window after the clear may still be counted
    function void clear_stats();
      for (int s = 0; s < cfg.slices; s++) begin
        for (int p = 0; p < cfg.parts; p++)
        for (int k = 0; k < 5; k++) begin
          stat[s][p][k] = 0;
          stat_maybe[s][p][k] = 0;
        end
        err_ce_hi[s] -= err_ce_lo[s];
        err_ue_hi[s] -= err_ue_lo[s];
        err_ce_lo[s] = 0;
        err_ue_lo[s] = 0;
      end
      stat_loose_until = now + 1 + REG_WINDOW + SLACK;
    endfunction

    function void stat_add(int slice, int part, int k);
      stat[slice][part][k]++;
      if (now < stat_loose_until) stat_maybe[slice][part][k]++;
    endfunction

    function void start_maint(bit [31:0] cmd);
      bit [3:0] op = cmd[3:0];
      la_t base;
      longint unsigned n;
      if (op == 4'h0 || op == 4'h4 || op == 4'hC) return;
      if (maint_active) check_maint_done();
      maint_op = op;
      maint_part = int'(cmd[7:4]) % cfg.parts;
      maint_way = int'(cmd[11:8]) % cfg.ways;
      maint_set = int'(cmd[27:16]) % cfg.sets;
      base = ({maint_hi[15:0], maint_lo} & ((la_t'(1) << cfg.pa_w) - 1)) >> 6;
      n = (longint'(maint_size) + 63) / 64;
      maint_first = base;
      maint_end = (longint'(base) + n > longint'(la_t'(1) << cfg.la_w)) ? (la_t'(1) << cfg.la_w) : base + la_t'(n);
      maint_start = now;
      maint_active = 1;
      maint_running = 1;
      if (maint_int == 0) maint_int = 1;
      if (op[3:2] == 2'd0) pf_maint_range();
    endfunction

    function bit maint_covers(fl_set st, int set, int w);
      if (!st.valid[w] || st.lost[w]) return 0;
      case (maint_op[3:2])
        2'd0: return st.la[w] >= maint_first && st.la[w] < maint_end;
        2'd1: return set == maint_set && w == maint_way;
        2'd2: return st.owner[w] == maint_part;
        default: return 1;
      endcase
    endfunction

    // lines an invalidating range or partition operation must have removed,
    // checked when the next command starts, since firmware waits for DONE
    function void check_maint_done();
      if (!maint_active || maint_op[1] != 1'b1) return;
      foreach (sets[k]) begin
        fl_set st = sets[k];
        for (int w = 0; w < st.ways; w++)
        if (maint_covers(st, k % cfg.sets, w) && st.fill[w] == null && st.born[w] < maint_start)
          error($sformatf(
                "line 0x%0h (slice %0d set %0d way %0d) still valid after maintenance op 0x%0h",
                st.la[w],
                k / cfg.sets,
                k % cfg.sets,
                w,
                maint_op
                ));
      end
    endfunction

    // reset

    function void reset_state();
      sets.delete();
      foreach (streams[s, k]) streams[s][k].valid = 0;
      pf_pages.delete();
      reset_regs();
      reset_errors();
      for (int s = 0; s < cfg.slices; s++) begin
        lfsr[s][0].load(seed_reg[15:0]);
        lfsr[s][1].load(seed_reg[31:16]);
        thr_exp[s].delete();
        thr_cycle[s] = -1;
        for (int p = 0; p < cfg.parts; p++) begin
          thr[s][p].cnt = '{default: 0};
          thr[s][p].level = pcfg(p).level;
          thr[s][p].prev = 0;
          thr[s][p].max = 0;
          thr[s][p].closes = 0;
          thr[s][p].phases = 0;
          thr[s][p].last_close = -1;
          thr[s][p].unsync = 0;
          thr[s][p].close_doubt = 0;
          thr[s][p].doubt_window = -1;
          thr[s][p].maybe = '{default: 0};
          thr[s][p].loose_until = 0;
          thr[s][p].raw = 0;
          thr[s][p].raw_known = 1;
          thr_discard[s][p] = 0;
          for (int k = 0; k < 6; k++) stat[s][p][k] = 0;
          for (int k = 0; k < 6; k++) stat_maybe[s][p][k] = 0;
          occupancy[s][p]  = 0;
          tok_anchor[s][p] = release_cycle;
          tok_window[s][p] = -1;
          tok_count[s][p]  = 0;
        end
      end
    endfunction

    // cached dirty data and writes in flight are lost; their lines become unknown
    function void reset_begin(longint cycle);
      if (in_reset) return;
      in_reset = 1;
      foreach (sets[k]) begin
        fl_set st = sets[k];
        for (int w = 0; w < st.ways; w++)
        if (st.valid[w] && (st.dirty[w] || st.dirty_unknown[w] || st.fill[w] != null)) make_unknown(st.la[w]);
      end
      foreach (lines[a]) begin
        fl_line l = lines[a];
        if (l.wr_done.size() > 0 || l.wb_pushed > l.wb_sent || l.miss != null) make_unknown(a);
        l.rd_req.delete();
        l.rd_done.delete();
        l.wr_pend.delete();
        l.wr_done.delete();
        l.miss = null;
        l.wb_pushed = 0;
        l.wb_sent = 0;
        l.wb_exp.delete();
        foreach (l.vers[i]) l.vers[i].pinned = 0;
      end
      reset_state();
    endfunction

    function void reset_end(longint cycle);
      if (!in_reset) return;
      in_reset = 0;
      release_cycle = cycle;
      for (int s = 0; s < cfg.slices; s++) for (int p = 0; p < cfg.parts; p++) tok_anchor[s][p] = cycle;
    endfunction

    // lines

    function fl_line line(la_t la);
      if (!lines.exists(la)) begin
        lines[la] = new(la);
        if (preset.exists(la)) lines[la].base = preset[la];
      end
      return lines[la];
    endfunction

    // the line's value now, with the bytes the model cannot know
    function void line_value(la_t la, output line_t d, output strb_t unknown);
      if (lines.exists(la)) lines[la].value_at(lines[la].head(), d, unknown);
      else begin
        d = preset.exists(la) ? preset[la] : fl_mem_init_line(la);
        unknown = 0;
      end
    endfunction

    // a line that a write, a reset or a memory error may have changed
    function bit line_written(la_t la);
      if (preset.exists(la)) return 1;
      return lines.exists(la) && lines[la].head() > 0;
    endfunction

    function void make_unknown(la_t la, strb_t s = '1);
      void'(line(la).add('0, s, 1));
    endfunction

    function fl_set get_set(int slice, int set);
      int k = slice * cfg.sets + set;
      if (!sets.exists(k)) sets[k] = new(cfg.ways);
      return sets[k];
    endfunction

    // testbench calls

`ifdef FL_NETLIST
    // A netlist has no commit monitor, so a write takes effect at its AW, in AW order, and a read may show
    // any prefix of the line's writes from those whose B came before its AR to those reported by its answer.
    // Memory writes of a line carry versions that never go back.
    longint netlist_reads_open;
    longint netlist_writes_open;
    longint netlist_reads_max;
    longint netlist_writes_max;
    longint netlist_reads_racing;
    longint netlist_reads_newer;
    longint netlist_mem_older;

    function void read_issued(int slice, la_t line_addr, int part, int burst, int index);
      fl_line l = line(line_addr);
      fl_rexp x = new;
      add_request(l, part, burst, index);
      l.rd_req[$].oldest = l.visible;
      x.part = part;
      x.seq = ++read_seq;
      x.ver = l.visible;
      x.cycle = now;
      l.rd_done.push_back(x);
      if (l.head() > l.visible) netlist_reads_racing++;
      if (++netlist_reads_open > netlist_reads_max) netlist_reads_max = netlist_reads_open;
    endfunction

    function void write_issued(int slice, la_t line_addr, line_t data, strb_t strb, int part, int burst, int index);
      fl_line l = line(line_addr);
      fl_wreq w = new;
      w.slice = slice;
      w.part  = part;
      w.burst = burst;
      w.index = index;
      w.data  = data;
      w.strb  = strb;
      void'(l.add(data, strb, 0));
      w.ver = l.head();
      l.wr_done.push_back(w);
      if (++netlist_writes_open > netlist_writes_max) netlist_writes_max = netlist_writes_open;
    endfunction

    // the oldest version in the range whose bytes under strb the data fits, or -1
    function longint first_fit(fl_line l, longint oldest, longint newest, line_t data, strb_t strb);
      for (longint v = oldest; v <= newest; v++) begin
        line_t d;
        strb_t unknown;
        bit fits = 1;
        l.value_at(v, d, unknown);
        for (int b = 0; b < 64 && fits; b++) if (strb[b] && !unknown[b] && d[b*8+:8] != data[b*8+:8]) fits = 0;
        if (fits) return v;
      end
      return -1;
    endfunction
`else
    function void read_issued(int slice, la_t line_addr, int part, int burst, int index);
      add_request(line(line_addr), part, burst, index);
    endfunction

    function void write_issued(int slice, la_t line_addr, line_t data, strb_t strb, int part, int burst, int index);
      fl_wreq w = new;
      w.slice = slice;
      w.part  = part;
      w.burst = burst;
      w.index = index;
      w.data  = data;
      w.strb  = strb;
      line(line_addr).wr_pend.push_back(w);
    endfunction
`endif

    function void add_request(fl_line l, int part, int burst, int index);
      fl_rreq q = new;
      q.part = part;
      q.burst = burst;
      q.index = index;
      q.seq = ++read_seq;
      l.rd_req.push_back(q);
    endfunction

    // reads: burst and index name the line request, and the answer is checked against its own commit
    function bit check_read(int slice, la_t line_addr, int burst, int index, line_t data, bit [1:0] resp,
                            output string msg);
      fl_line l;
      fl_rreq q;
      msg = "";
      reads_checked++;
      if (lines.exists(line_addr)) begin
        l = lines[line_addr];
        foreach (l.rd_req[i])
        if (l.rd_req[i].burst == burst && l.rd_req[i].index == index && !l.rd_req[i].answered) begin
          q = l.rd_req[i];
          break;
        end
      end
      if (q == null) begin
        msg = "answer to a read line request the model was not told of";
        error($sformatf("slice %0d line 0x%0h: %s", slice, line_addr, msg));
        return 0;
      end
      q.answered = 1;
      q.data = data;
      q.resp = resp;
`ifdef FL_NETLIST
      q.newest = l.head();
      netlist_reads_open--;
      if (resp == R_OKAY && first_fit(l, q.oldest, q.newest, data, '1) > q.oldest) netlist_reads_newer++;
`endif
      if (reads_paired(l, q.part)) begin
        settle_reads(l, q.part);
        return 1;
      end
      msg = read_mismatch(l, q);
      error($sformatf("slice %0d line 0x%0h: %s", slice, line_addr, msg));
      drop_read(l, q);
      return 0;
    endfunction

    // response and value a committed read must return, with the bytes it may return freely
    function void read_expect(fl_line l, fl_rexp x, output bit [1:0] want, output bit any_error, output line_t d,
                              output line_t free);
      strb_t unk;
      want = R_OKAY;
      any_error = 0;
      if (x.kind == 1) want = R_SLVERR;
      else if (x.kind == 2 && x.miss.status == 2) begin
        want = x.miss.fail_resp;
        any_error = !x.miss.resp_known;
      end else if (x.kind == 2 && from_buffer(x.miss) && x.miss.wbb_poison != 0 && !x.after_full) want = R_SLVERR;
      l.value_at(x.ver, d, unk);
      for (int b = 0; b < 64; b++) free[b*8+:8] = {8{unk[b]}};
    endfunction

    function bit answer_fits(bit [1:0] want, bit any_error, line_t d, line_t free, line_t data, bit [1:0] resp);
      if (any_error ? (resp != R_SLVERR && resp != R_DECERR) : (resp != want)) return 0;
      return resp != R_OKAY || ((data ^ d) & ~free) == '0;
    endfunction

    function bit read_matches(fl_line l, fl_rexp x, line_t data, bit [1:0] resp, output string why);
      bit [1:0] want;
      bit any_error;
      line_t d;
      line_t free;
      why = "";
      read_expect(l, x, want, any_error, d, free);
      if (any_error ? (resp != R_SLVERR && resp != R_DECERR) : (resp != want)) begin
        why = $sformatf("expected resp %0d, observed %0d (read committed at cycle %0d)", want, resp, x.cycle);
        return 0;
      end
      if (resp != R_OKAY) return 1;
      for (int b = 0; b < 64; b++)
      if (free[b*8] == 1'b0 && d[b*8+:8] != data[b*8+:8]) begin
        why = $sformatf(
            "byte %0d expected 0x%02h observed 0x%02h (read committed at cycle %0d)",
            b,
            d[b*8+:8],
            data[b*8+:8],
            x.cycle
        );
        return 0;
      end
      return 1;
    endfunction

    // The commit monitor does not carry the AXI ID, and reads of one line and partition may commit in either
    // order, so a commit is bound to its request only through the answers. The pairing holds while every
    // answered request can take a committed read of its partition made after its issue that its answer fits,
    // and every committed read can belong to an issued request. Each half is a bipartite matching, and a
    // matching that meets both exists when each half has one (Mendelsohn-Dulmage).
    function bit reads_paired(fl_line l, int part);
      fl_rreq reqs[$];
      fl_rexp recs[$];
      bit edge_ok[];
      bit answered_edge[];
      bit record_edge[];
      int answered[$];
      int nq;
      int nr;

      foreach (l.rd_req[i]) if (l.rd_req[i].part == part) reqs.push_back(l.rd_req[i]);
      foreach (l.rd_done[j]) if (l.rd_done[j].part == part) recs.push_back(l.rd_done[j]);
      nq = reqs.size();
      nr = recs.size();
      edge_ok = new[nq * nr];

      // candidate pairs
`ifdef FL_NETLIST
      foreach (recs[j])
        foreach (reqs[i])
        edge_ok[i*nr+j] = recs[j].seq > reqs[i].seq && (!reqs[i].answered ||
            (reqs[i].resp == R_OKAY && first_fit(l, recs[j].ver, reqs[i].newest, reqs[i].data, '1) >= 0));
`else
      foreach (recs[j]) begin
        bit [1:0] want;
        bit any_error;
        line_t d;
        line_t free;
        read_expect(l, recs[j], want, any_error, d, free);
        foreach (reqs[i])
        edge_ok[i*nr+j] = recs[j].seq > reqs[i].seq &&
            (!reqs[i].answered || answer_fits(want, any_error, d, free, reqs[i].data, reqs[i].resp));
      end
`endif

      // every answer to a commit
      foreach (reqs[i]) if (reqs[i].answered) answered.push_back(i);
      answered_edge = new[answered.size() * nr];
      foreach (answered[a]) for (int j = 0; j < nr; j++) answered_edge[a*nr+j] = edge_ok[answered[a]*nr+j];
      if (matching_size(answered.size(), nr, answered_edge) != answered.size()) return 0;

      // every commit to a request
      record_edge = new[nr * nq];
      for (int j = 0; j < nr; j++) for (int i = 0; i < nq; i++) record_edge[j*nq+i] = edge_ok[i*nr+j];
      return matching_size(nr, nq, record_edge) == nr;
    endfunction

    // maximum bipartite matching by breadth-first augmenting paths
    function int matching_size(int nl, int nr, bit adj[]);
      int owner[];
      int mate[];
      int size = 0;
      owner = new[nr];
      mate = new[nl];
      foreach (owner[v]) owner[v] = -1;
      foreach (mate[u]) mate[u] = -1;
      for (int u = 0; u < nl; u++) begin
        int from[];
        bit seen[];
        int queue[$];
        bit done = 0;
        from = new[nr];
        seen = new[nr];
        queue.push_back(u);
        while (queue.size() > 0 && !done) begin
          int a = queue.pop_front();
          for (int v = 0; v < nr && !done; v++)
          if (adj[a*nr+v] && !seen[v]) begin
            seen[v] = 1;
            from[v] = a;
            if (owner[v] < 0) begin
              int w = v;
              while (!done) begin
                int left = from[w];
                int next = mate[left];
                owner[w] = left;
                mate[left] = w;
                if (left == u) done = 1;
                else w = next;
              end
            end else queue.push_back(owner[v]);
          end
        end
        if (done) size++;
      end
      return size;
    endfunction

    // Requests issued before the oldest unanswered one of the partition are all answered, and the commits
    // before it can belong only to them. When the two counts agree they pair among themselves and leave.
    function void settle_reads(fl_line l, int part);
      longint open = 64'h7FFF_FFFF_FFFF_FFFF;
      int n_req = 0;
      int n_rec = 0;
      foreach (l.rd_req[i]) if (l.rd_req[i].part == part && !l.rd_req[i].answered && l.rd_req[i].seq < open)
        open = l.rd_req[i].seq;
      foreach (l.rd_req[i]) if (l.rd_req[i].part == part && l.rd_req[i].seq < open) n_req++;
      foreach (l.rd_done[j]) if (l.rd_done[j].part == part && l.rd_done[j].seq < open) n_rec++;
      if (n_req == 0 || n_req != n_rec) return;
      for (int i = l.rd_req.size() - 1; i >= 0; i--)
      if (l.rd_req[i].part == part && l.rd_req[i].seq < open) l.rd_req.delete(i);
      for (int j = l.rd_done.size() - 1; j >= 0; j--)
      if (l.rd_done[j].part == part && l.rd_done[j].seq < open) l.rd_done.delete(j);
    endfunction

`ifdef FL_NETLIST
    function string read_mismatch(fl_line l, fl_rreq q);
      line_t d;
      strb_t unknown;
      string first = "";
      if (q.resp != R_OKAY) return $sformatf("resp %0d, expected %0d", q.resp, R_OKAY);
      if (first_fit(l, q.oldest, q.newest, q.data, '1) >= 0)
        return "the answer fits one of its versions, but the other answers of the line need them";
      l.value_at(q.oldest, d, unknown);
      for (int b = 0; b < 64 && first == ""; b++)
      if (!unknown[b] && d[b*8+:8] != q.data[b*8+:8])
        first = $sformatf("; oldest: byte %0d expected 0x%02h observed 0x%02h", b, d[b*8+:8], q.data[b*8+:8]);
      if (q.oldest > l.base_ver && first_fit(l, l.base_ver, q.oldest - 1, q.data, '1) >= 0)
        first = {first, $sformatf(", and it fits the older version %0d", first_fit(l, l.base_ver, q.oldest - 1, q.data, '1))};
      return $sformatf("the answer fits none of versions %0d to %0d of the line%s", q.oldest, q.newest, first);
    endfunction
`else
    function string read_mismatch(fl_line l, fl_rreq q);
      string first = "";
      int own = 0;
      int fits = 0;
      foreach (l.rd_done[j])
      if (l.rd_done[j].part == q.part && l.rd_done[j].seq > q.seq) begin
        string why;
        if (read_matches(l, l.rd_done[j], q.data, q.resp, why)) fits++;
        else if (first == "") first = why;
        own++;
      end
      if (own == 0) return $sformatf("no read of partition %0d committed since this one was issued", q.part);
      if (fits == 0)
        return $sformatf("%0d reads of partition %0d committed since this one was issued, none matches; oldest: %s",
                         own, q.part, first);
      return $sformatf("the answer fits %0d of %0d reads of partition %0d committed since this one was issued, %s",
                       fits, own, q.part, "but the other answers of the line need them");
    endfunction
`endif

    // After a mismatch the request leaves with the oldest commit it could have made whose removal lets the
    // rest of the line pair again, so one fault is reported once and does not spread to the next answers.
    function void drop_read(fl_line l, fl_rreq q);
      int first = -1;
      foreach (l.rd_req[i])
      if (l.rd_req[i] == q) begin
        l.rd_req.delete(i);
        break;
      end
      for (int j = 0; j < l.rd_done.size(); j++)
      if (l.rd_done[j].part == q.part && l.rd_done[j].seq > q.seq) begin
        fl_rexp x = l.rd_done[j];
        l.rd_done.delete(j);
        if (reads_paired(l, q.part)) return;
        l.rd_done.insert(j, x);
        if (first < 0) first = j;
      end
      if (first >= 0) l.rd_done.delete(first);
    endfunction

    function bit [1:0] write_resp(fl_wreq w, output bit any_error);
      any_error = 0;
      if (w.kind == 1) return R_SLVERR;
      if (w.kind == 2 && w.miss.status == 2) begin
        any_error = !w.miss.resp_known;
        return w.miss.fail_resp;
      end
      return R_OKAY;
    endfunction

    // writes of one line commit in AW order, so each commit is tied to its own line request, and a B takes
    // exactly the line requests of its burst
    function bit check_bresp(int slice, int burst, la_t req_la[$], bit [1:0] resp, output string msg);
      bit [1:0] worst = R_OKAY;
      bit loose = 0;
      int missing = -1;
      msg = "";
      foreach (req_la[i]) begin
        fl_line l;
        fl_wreq w;
        bit any;
        bit [1:0] r;
        if (lines.exists(req_la[i])) begin
          l = lines[req_la[i]];
          foreach (l.wr_done[j])
          if (l.wr_done[j].burst == burst && l.wr_done[j].index == i) begin
            w = l.wr_done[j];
            l.wr_done.delete(j);
            break;
          end
        end
        if (w == null) begin
          if (missing < 0) missing = i;
          continue;
        end
`ifdef FL_NETLIST
        if (w.ver > l.visible) l.visible = w.ver;
        netlist_writes_open--;
`endif
        r = write_resp(w, any);
        if (any) loose = 1;
        if (severity(r) > severity(worst)) worst = r;
      end
      if (missing >= 0) begin
        msg = $sformatf("B before the model saw line request %0d (line 0x%0h) committed", missing, req_la[missing]);
        error($sformatf("slice %0d: %s", slice, msg));
        return 0;
      end
      if (resp == worst || (loose && worst != R_OKAY && (resp == R_SLVERR || resp == R_DECERR))) return 1;
      msg = $sformatf("BRESP %0d, model expects %0d", resp, worst);
      error($sformatf("slice %0d line 0x%0h: %s", slice, req_la[0], msg));
      return 0;
    endfunction

    // error injection

    // An injected error is applied only after the commits of this falling
    // edge, or of the next one when it is told between edges, because those
    // commits may have read the tag row before the flip landed. A model fed
    // by hand, with no monitor, applies it at once.
    typedef struct {
      bit on_tag;
      int slice;
      int set;
      int way;
      la_t la;
      int word;
      int bits;
    } held_error_t;
    held_error_t held_errors[$];

    function void tag_error(int slice, int set, int way, int bits);
      if (monitors_running && $time != last_drain && active == this) begin
        held_errors.push_back(held_error_t'{1, slice, set, way, 0, 0, bits});
        return;
      end
      apply_tag_error(slice, set, way, bits);
    endfunction

    function void data_error(int slice, la_t line_addr, int word, int bits);
      if (monitors_running && $time != last_drain && active == this) begin
        held_errors.push_back(held_error_t'{0, slice, 0, 0, line_addr, word, bits});
        return;
      end
      apply_data_error(slice, line_addr, word, bits);
    endfunction

    function void apply_held_errors();
      foreach (held_errors[i])
      if (held_errors[i].on_tag)
        apply_tag_error(held_errors[i].slice, held_errors[i].set, held_errors[i].way, held_errors[i].bits);
      else apply_data_error(held_errors[i].slice, held_errors[i].la, held_errors[i].word, held_errors[i].bits);
      held_errors.delete();
    endfunction

    function void apply_tag_error(int slice, int set, int way, int bits);
      fl_set st = get_set(slice, set);
      if (bits == 1 && !st.lost[way]) st.tag_ce[way] = 1'b1;
      if (bits < 2) return;
      st.lost_logged[way] = 1'b0;
      st.tag_ce[way] = 1'b0;
      if (st.valid[way] && !st.lost[way] && (st.dirty[way] || st.dirty_unknown[way])) make_unknown(st.la[way]);
      st.lost[way] = 1;
      st.fill[way] = null;
    endfunction

    function void rstate_error(int slice, int set);
      get_set(slice, set).rstate_bad = 1;
    endfunction

    function void apply_data_error(int slice, la_t line_addr, int word, int bits);
      fl_set st = get_set(slice, cfg.set_of(line_addr));
      int w = st.find(line_addr);
      if (w < 0) return;
      if (bits == 1) st.ce_words[w][word] = 1'b1;
      if (bits < 2) return;
      st.poison[w][word] = 1'b1;
      st.ce_words[w][word] = 1'b0;
    endfunction

    // memory writes

    function void expect_write(la_t la, line_t d, strb_t unknown, strb_t strb, bit exact, bit [7:0] poison,
                               string cause);
      fl_wb_exp x = new;
      x.data = d;
      x.unknown = unknown;
      x.strb = strb;
      x.exact = exact;
      x.poison = poison;
      x.cycle = now;
      x.cause = cause;
      line(la).wb_exp.push_back(x);
    endfunction

    function bit write_matches(fl_wb_exp x, line_t d, strb_t strb, output string why);
      why = "";
      if (x.exact ? (strb != x.strb) : ((strb & x.strb) != x.strb)) begin
        why = $sformatf("strobes 0x%016h, expected %s0x%016h", strb, x.exact ? "" : "at least ", x.strb);
        return 0;
      end
      for (int b = 0; b < 64; b++)
      if (strb[b] && !x.unknown[b] && d[b*8+:8] != x.data[b*8+:8]) begin
        why = $sformatf("byte %0d is 0x%02h, expected 0x%02h", b, d[b*8+:8], x.data[b*8+:8]);
        return 0;
      end
      return 1;
    endfunction

    // a write whose AW and W have both reached memory, where an older expected
    // write that it passes was taken over from the write-back buffer by a miss
    function void mem_write(int slice, la_t la, line_t d, strb_t strb, longint cycle);
      fl_line l;
      fl_wb_exp x;
      string why;
      string first;
      int found = -1;
      la &= cfg.la_mask();
`ifdef FL_NETLIST
      // no write-back is predicted without commits, so a memory write must carry a version of the line that
      // a reported write made, no older than the last one written
      mem_writes_checked++;
      if (!line_written(la)) begin
        error($sformatf("slice %0d cycle %0d: memory write of line 0x%0h, which no reported write changed",
                        slice, cycle, la));
        return;
      end
      begin
        longint oldest;
        longint ver;
        l = line(la);
        oldest = (l.mem_ver == 0 && !preset.exists(la)) ? 1 : l.mem_ver;
        ver = first_fit(l, oldest, l.head(), d, strb);
        if (ver < 0) begin
          line_t want;
          strb_t unknown;
          l.value_at(l.head(), want, unknown);
          for (int b = 0; b < 64; b++)
          if (strb[b] && !unknown[b] && d[b*8+:8] != want[b*8+:8]) begin
            first = $sformatf("; newest: byte %0d is 0x%02h, expected 0x%02h", b, d[b*8+:8], want[b*8+:8]);
            break;
          end
          error($sformatf("slice %0d cycle %0d: memory write of line 0x%0h fits none of versions %0d to %0d%s",
                          slice, cycle, la, oldest, l.head(), first));
          return;
        end
        if (ver < l.head()) netlist_mem_older++;
        l.mem_ver = ver;
      end
      return;
`endif
      l = line(la);
      mem_writes_checked++;
      if (l.wb_exp.size() == 0) begin
        error($sformatf("slice %0d cycle %0d: memory write of line 0x%0h, which the model holds no write-back for",
                        slice, cycle, la));
        return;
      end
      foreach (l.wb_exp[i]) begin
        if (write_matches(l.wb_exp[i], d, strb, why)) begin
          found = i;
          break;
        end
        if (i == 0) first = why;
      end
      if (found < 0) begin
        x = l.wb_exp.pop_front();
        error($sformatf("slice %0d cycle %0d: memory write of line 0x%0h matches none of %0d expected, oldest (%s at cycle %0d): %s",
                        slice, cycle, la, l.wb_exp.size() + 1, x.cause, x.cycle, first));
        return;
      end
      repeat (found) void'(l.wb_exp.pop_front());
      x = l.wb_exp.pop_front();
      if (x.poison != 0) poison_push(slice, la, cycle);
    endfunction

    // error log

    function void reset_errors();
      for (int s = 0; s < cfg.slices; s++) begin
        err_ce_lo[s] = 0;
        err_ce_hi[s] = 0;
        err_ue_lo[s] = 0;
        err_ue_hi[s] = 0;
        err_recs[s].delete();
        err_over_base[s] = 0;
        pq[s].delete();
        pq_over[s] = 0;
      end
      int_lo = '{default: 0};
      int_hi = '{default: 0};
      int_last = '{default: -1000};
      int_enable = 7'h0A;
      maint_int = 0;
      maint_running = 0;
      scrub_since_reset = 0;
      foreach (scrub_last[s]) scrub_last[s] = '{-1, -1};
    endfunction

    function void raise_int(int b, bit certain, longint cycle);
      int_hi[b]++;
      if (certain) int_lo[b]++;
      int_last[b] = cycle;
    endfunction

    // ce and ue are the certain counts and ce_extra and ue_extra what may come
    // on top, while certain tells whether the record itself is certain
    function void log_error(int slice, int code, int set, bit [15:0] ways, la_t addr, int ce, int ue, int ce_extra,
                            int ue_extra, bit certain, longint cycle);
      fl_err_rec r = new;
      bit rec_certain = certain;
      err_ce_lo[slice] += ce;
      err_ue_lo[slice] += ue;
      err_ce_hi[slice] += ce + ce_extra;
      err_ue_hi[slice] += ue + ue_extra;

      // a data bank adds a report to its pending record, so one close behind may not be a record of its own
      if (code == LOG_DATA_CE || code == LOG_DATA_UE)
        for (int i = 0; i < err_recs[slice].size(); i++)
        if ((err_recs[slice][i].code == LOG_DATA_CE || err_recs[slice][i].code == LOG_DATA_UE) &&
            (err_recs[slice][i].set & 3) == (set & 3) && cycle - err_recs[slice][i].cycle <= LOG_SKEW)
          rec_certain = 0;
      r.cycle = cycle;
      r.code = code;
      r.set = set;
      r.ways = ways;
      r.addr = addr;
      r.certain = rec_certain;
      err_recs[slice].push_back(r);

      case (code)
        LOG_TAG_CE, LOG_DATA_CE, LOG_RSTATE: raise_int(INT_CE, certain, cycle);
        LOG_TAG_UE, LOG_DATA_UE, LOG_POISON_WB: raise_int(INT_UE, certain, cycle);
        LOG_FILL: raise_int(INT_FILL, certain, cycle);
        LOG_MEM_WRITE: raise_int(INT_WRITE, certain, cycle);
        default: ;
      endcase
      if (code == LOG_TAG_UE && ce + ce_extra > 0) raise_int(INT_CE, 0, cycle);
      if (code == LOG_DATA_UE && ce + ce_extra > 0) raise_int(INT_CE, 0, cycle);
    endfunction

    function void poison_push(int slice, la_t la, longint cycle);
      log_error(slice, LOG_POISON_WB, 0, 0, la, 0, 1, 0, 0, 1, cycle);
      if (pq[slice].size() < PQ_DEPTH) pq[slice].push_back(la);
      else pq_over[slice] = 1;
      raise_int(INT_POISON, 1, cycle);
    endfunction

    // every commit reads its tag row, so a lost way is logged at least once and
    // maybe again at every later commit, and a correctable way until a commit
    // that is not refused rewrites the row
    function void tag_detect(int slice, int set, bit refused, longint cycle);
      fl_set st;
      bit [15:0] lost;
      bit [15:0] fresh;
      int ce;
      if (slice < 0 || slice >= cfg.slices || set < 0 || set >= cfg.sets) return;
      st = get_set(slice, set);
      lost = st.lost_mask();
      if (lost == 0 && st.tag_ce == 0 && !st.rstate_bad) return;
      fresh = refused ? 16'h0 : (lost & ~st.lost_logged);
      ce = $countones(st.tag_ce) + int'(st.rstate_bad);
      // the pipe reports one record per commit, with the highest code present
      if (st.rstate_bad) begin
        log_error(slice, LOG_RSTATE, set, 0, 0, refused ? 0 : ce, $countones(fresh), refused ? ce : 0,
                  $countones(lost & ~fresh), !refused, cycle);
        if (lost != 0) raise_int(INT_UE, fresh != 0, cycle);
        if (!refused) begin
          rstate_resets++;
          st.rrpv.delete();
          st.rrpv.push_back('1);
          for (int w = 0; w < st.ways; w++) begin
            st.accessed[w] = 0;
            st.prefetched[w] = 0;
          end
          st.rstate_bad = 0;
        end
      end else if (lost != 0) begin
        log_error(slice, LOG_TAG_UE, set, lost, 0, refused ? 0 : ce, $countones(fresh), refused ? ce : 0,
                  $countones(lost & ~fresh), fresh != 0, cycle);
        if (!refused && ce > 0) raise_int(INT_CE, 1, cycle);
      end else log_error(slice, LOG_TAG_CE, set, st.tag_ce, 0, refused ? 0 : ce, 0, refused ? ce : 0, 0, !refused,
                         cycle);
      if (!refused) begin
        st.lost_logged |= lost;
        st.tag_ce = 0;
      end
    endfunction

    // a correctable word is corrected by a later read-correct-write, so reads
    // of the row until then may log it again
    function void data_read(int slice, int set, int w, la_t la, bit victim, longint cycle);
      fl_set st = get_set(slice, set);
      int ue = $countones(st.poison[w]);
      int ce = $countones(st.ce_words[w]);
      int ce_maybe = $countones(st.ce_maybe[w] & ~st.ce_words[w]);
      bit [15:0] way = 16'h1 << w;
      if (victim) begin
        // poison of a victim is reported when its write-back is sent
        if (ce + ce_maybe > 0) log_error(slice, LOG_DATA_CE, set, way, la, 0, 0, ce + ce_maybe, 0, 0, cycle);
      end else if (ue > 0) log_error(slice, LOG_DATA_UE, set, way, la, 0, 1, ce + ce_maybe, ue - 1, 1, cycle);
      else if (ce > 0) log_error(slice, LOG_DATA_CE, set, way, la, 1, 0, ce - 1 + ce_maybe, 0, 1, cycle);
      else if (ce_maybe > 0) log_error(slice, LOG_DATA_CE, set, way, la, 0, 0, ce_maybe, 0, 0, cycle);
      st.ce_maybe[w] |= st.ce_words[w];
      st.ce_words[w] = 0;
    endfunction

    function void misroute(longint cycle);
      raise_int(INT_MISROUTE, 1, cycle);
    endfunction

    function void maint_done_seen();
      check_maint_done();
      maint_active = 0;
      maint_running = 0;
      if (maint_int == 1) maint_int = 2;
    endfunction

    function bit int_expected(int b, output bit known);
      known = 1;
      if (b == INT_MAINT) begin
        known = (maint_int != 1);
        return maint_int != 0;
      end
      known = (int_lo[b] > 0) || (int_hi[b] == 0);
      return int_lo[b] > 0;
    endfunction

    // INT_STATUS as read, and the interrupt outputs some cycles later
    function void check_int_status(bit [31:0] v, bit irq_error, bit irq_maint, string where);
      string names[7] = '{"CE", "UE", "FILL_ERR", "WRITE_ERR", "POISON", "MAINT_DONE", "MISROUTE"};
      bit [6:0] st = v[6:0];
      if (v[31:7] != 0) error($sformatf("%s: INT_STATUS 0x%08h has reserved bits set", where, v));
      for (int b = 0; b < 7; b++) begin
        bit known;
        bit want = int_expected(b, known);
        if (known && st[b] != want)
          error($sformatf("%s: INT_STATUS.%s is %0b, expected %0b (%0d certain and %0d possible events since the last clear)",
                          where, names[b], st[b], want, int_lo[b], int_hi[b]));
      end
      if (irq_error != |(st & int_enable & 7'h5F))
        error($sformatf("%s: irq_error %0b with INT_STATUS 0x%02h and INT_ENABLE 0x%02h", where, irq_error, st,
                        int_enable));
      if (irq_maint != (st[INT_MAINT] & int_enable[INT_MAINT]))
        error($sformatf("%s: irq_maint %0b with INT_STATUS 0x%02h and INT_ENABLE 0x%02h", where, irq_maint, st,
                        int_enable));
    endfunction

    function bit rec_fits(fl_err_rec r, int code, int set, int way, la_t addr);
      bit has_set = (r.code <= LOG_DATA_UE) || r.code == LOG_RSTATE;
      bit has_way = (r.code <= LOG_DATA_UE);
      bit has_addr = (r.code >= LOG_DATA_CE && r.code != LOG_RSTATE);
      if (code != r.code) return 0;
      if (set != (has_set ? r.set : 0)) return 0;
      if (has_way ? !r.ways[way] : (way != 0)) return 0;
      if (addr != (has_addr ? r.addr : 0)) return 0;
      return 1;
    endfunction

    function string rec_str(fl_err_rec r);
      return $sformatf("type %0d set %0d ways 0x%0h line 0x%0h at cycle %0d%s", r.code, r.set, r.ways, r.addr,
                       r.cycle, r.certain ? "" : " (possible)");
    endfunction

    // ERR_COUNT, ERR_INFO with ERR_ADDR, and PQ_STATUS of one slice
    function void check_slice_errors(int s, bit [31:0] count, bit [31:0] info, bit [31:0] addr_lo,
                                     bit [31:0] addr_hi, bit [31:0] pq_status, string where);
      longint ce_hi = err_ce_hi[s];
      longint ue_hi = err_ue_hi[s];
      longint ce_lo = (err_ce_lo[s] > 16'hFFFF) ? 16'hFFFF : err_ce_lo[s];
      longint ue_lo = (err_ue_lo[s] > 16'hFFFF) ? 16'hFFFF : err_ue_lo[s];
      int certain = 0;
      int possible = 0;
      longint first = -1;
      bit valid = info[0];
      bit over = info[1];
      int code = int'(info[6:4]);
      int way = int'(info[11:8]);
      int set = int'(info[27:16]);
      la_t addr = la_t'({addr_hi[15:0], addr_lo[31:6]}) & cfg.la_mask();
      string tag = $sformatf("%s: slice %0d", where, s);
      if (ce_hi > 16'hFFFF) ce_hi = 16'hFFFF;
      if (ue_hi > 16'hFFFF) ue_hi = 16'hFFFF;
      if (count[15:0] < ce_lo || count[15:0] > ce_hi)
        error($sformatf("%s ERR_COUNT.CE is %0d, model expects %0d to %0d", tag, count[15:0], ce_lo, ce_hi));
      if (count[31:16] < ue_lo || count[31:16] > ue_hi)
        error($sformatf("%s ERR_COUNT.UE is %0d, model expects %0d to %0d", tag, count[31:16], ue_lo, ue_hi));

      for (int i = 0; i < err_recs[s].size(); i++) begin
        if (err_recs[s][i].certain) begin
          certain++;
          if (first < 0) first = err_recs[s][i].cycle;
        end else possible++;
      end
      if (certain > 0 && !valid)
        error($sformatf("%s ERR_INFO.VALID is 0, model expects the capture of %s", tag, rec_str(err_recs[s][0])));
      if (valid && certain + possible == 0)
        error($sformatf("%s ERR_INFO.VALID is 1 (type %0d set %0d way %0d line 0x%0h), model expects no error",
                        tag, code, set, way, addr));
      if (valid && certain + possible > 0) begin
        bit fits = 0;
        for (int i = 0; i < err_recs[s].size(); i++)
        if ((first < 0 || err_recs[s][i].cycle <= first + LOG_SKEW) && rec_fits(err_recs[s][i], code, set, way, addr))
          fits = 1;
        if (!fits)
          error($sformatf("%s ERR_INFO captures type %0d set %0d way %0d line 0x%0h, model expects %s%s", tag, code,
                          set, way, addr, rec_str(err_recs[s][0]),
                          (err_recs[s].size() > 1) ? $sformatf(" or one of %0d later records", err_recs[s].size() - 1) : ""));
      end
      if (info[31:28] != 0 || info[15:12] != 0 || info[7] != 0 || info[3:2] != 0)
        error($sformatf("%s ERR_INFO 0x%08h has reserved bits set", tag, info));

      // a record after the capture or a second one in its cycle sets OVERFLOW,
      // and after OVERFLOW alone was cleared one more record sets it
      begin
        int need = (err_over_base[s] > 0) ? 1 : 2;
        certain = 0;
        possible = 0;
        for (int i = err_over_base[s]; i < err_recs[s].size(); i++)
        if (err_recs[s][i].certain) certain++;
        else possible++;
        if (certain >= need && !over)
          error($sformatf("%s ERR_INFO.OVERFLOW is 0 after %0d records", tag, certain));
        if (over && certain + possible < need)
          error($sformatf("%s ERR_INFO.OVERFLOW is 1, model expects %s", tag,
                          need == 2 ? "at most one record" : "no record since OVERFLOW was cleared"));
      end

      if (int'(pq_status[3:0]) != pq[s].size())
        error($sformatf("%s PQ_STATUS.COUNT is %0d, model expects %0d", tag, pq_status[3:0], pq[s].size()));
      if (pq_status[8] != pq_over[s])
        error($sformatf("%s PQ_STATUS.OVERFLOW is %0b, model expects %0b", tag, pq_status[8], pq_over[s]));
    endfunction

    // the order of pushes close together is free, so the popped entries are
    // compared as a set
    function string error_summary();
      longint ce = 0;
      longint ue = 0;
      int records = 0;
      for (int s = 0; s < cfg.slices; s++) begin
        ce += err_ce_lo[s];
        ue += err_ue_lo[s];
        records += err_recs[s].size();
      end
      return $sformatf("%0d correctable and %0d uncorrectable events certain, %0d records since the last capture clear",
                       ce, ue, records);
    endfunction

    function void check_popped(int s, la_t popped[$], string where);
      la_t want[$] = pq[s];
      foreach (popped[i]) begin
        int k = -1;
        foreach (want[j])
        if (want[j] == popped[i]) begin
          k = j;
          break;
        end
        if (k < 0) error($sformatf("%s: slice %0d popped line 0x%0h from the poisoned-address queue, model holds %0d other lines",
                                   where, s, popped[i], want.size()));
        else want.delete(k);
      end
      foreach (want[j])
      error($sformatf("%s: slice %0d poisoned-address queue lacks line 0x%0h", where, s, want[j]));
      pq[s].delete();
    endfunction

    // registers

    // predicted range of a partition register of a slice, and a second range
    // for the upper field of a register with two
    function void reg_range(int s, int p, int offset, output longint lo, output longint hi, output longint lo2,
                            output longint hi2, output bit known);
      fl_thr_state t = thr[s][p];
      known = !(offset >= 'h18 && t.unsync);
      lo2 = 0;
      hi2 = 0;
      case (offset)
        'h00, 'h04, 'h08, 'h0C, 'h10: begin
          int k = offset / 4;
          hi = stat[s][p][k];
          lo = hi - stat_maybe[s][p][k];
        end
        'h14: begin
          lo = occupancy_now(s, p);
          hi = lo;
        end
        'h18: begin
          lo = t.level;
          hi = t.level;
          if (t.close_doubt == 0) begin
            lo2 = t.closes & 16'hFFFF;
            hi2 = lo2;
          end else begin
            lo2 = (t.closes > t.close_doubt) ? t.closes - t.close_doubt : 0;
            hi2 = t.closes + t.close_doubt;
            if (hi2 > 16'hFFFF) begin
              lo2 = 0;
              hi2 = 16'hFFFF;
            end
          end
        end
        'h1C: begin
          lo = t.prev;
          hi = t.prev;
          lo2 = t.max;
          hi2 = t.max;
        end
        'h20: begin
          lo = t.raw;
          hi = t.raw;
          known = t.raw_known && !t.unsync;
        end
        'h24: begin
          hi = t.cnt[0];
          lo = hi - t.maybe[0];
          hi2 = t.cnt[1];
          lo2 = hi2 - t.maybe[1];
        end
        'h28: begin
          hi = t.cnt[2];
          lo = hi - t.maybe[2];
        end
        'h2C: begin
          hi = t.cnt[3];
          lo = hi - t.maybe[3];
          hi2 = t.cnt[4];
          lo2 = hi2 - t.maybe[4];
        end
        default: known = 0;
      endcase
    endfunction

    // every pending interval close is decided and its result is due
    function bit throttle_settled();
      for (int s = 0; s < cfg.slices; s++) begin
        thr_flush(s, now + 1);
        for (int i = 0; i < thr_exp[s].size(); i++)
        if (thr_exp[s][i].policy != 1 && !thr_exp[s][i].loose && now - thr_exp[s][i].cycle <= 28 * cfg.parts + SLACK)
          return 0;
      end
      return 1;
    endfunction

    // dispatch

    function void process(fl_mon_ev e);
      if (e.cycle > now) now = e.cycle;
      if (e.kind == EV_RESET) begin
        if (e.rst) reset_begin(e.cycle);
        else reset_end(e.cycle);
        return;
      end
      if (in_reset) return;
      case (e.kind)
        EV_MEM_AR, EV_MEM_R, EV_MEM_AW, EV_MEM_B: mem_event(e);
        EV_COMMIT: commit(e);
        EV_TAG: tag_events(e);
        EV_THR: thr_result(e);
        default: ;
      endcase
    endfunction

    function void mem_event(fl_mon_ev e);
      fl_line l = line(e.addr);
      mem_events++;
      if (e.kind == EV_MEM_R && (e.resp == R_SLVERR || e.resp == R_DECERR))
        log_error(e.slice, LOG_FILL, 0, 0, e.addr, 0, 1, 0, 0, 1, e.cycle);
      case (e.kind)
        EV_MEM_AR: if (l.miss != null && !l.miss.r_seen) l.miss.ar_seen = 1;
        EV_MEM_R:
        if (l.miss != null && !l.miss.r_seen && l.miss.commit_cycle <= e.cycle) begin
          l.miss.r_seen  = 1;
          l.miss.r_cycle = e.cycle;
          if (e.resp == R_SLVERR || e.resp == R_DECERR) fail_miss(l.miss, e.resp, 1);
          else l.miss.status = 1;
        end
        EV_MEM_AW: l.wb_sent++;
        EV_MEM_B:
        if (e.resp == R_SLVERR || e.resp == R_DECERR) begin
          make_unknown(e.addr);
          // a read still to be answered from memory finds the line without the failed write
          foreach (l.rd_done[j])
          if (l.rd_done[j].miss != null && !l.rd_done[j].miss.r_seen) l.rd_done[j].ver = l.head();
          log_error(e.slice, LOG_MEM_WRITE, 0, 0, e.addr, 0, 1, 0, 0, 1, e.cycle);
        end
        default:   ;
      endcase
    endfunction

    function int occupancy_now(int slice, int part);
      int top = 2 * cfg.sets * cfg.ways - 1;
      int n = occupancy[slice][part];
      return (n < 0) ? 0 : (n > top) ? top : n;
    endfunction

    function void fail_miss(fl_miss m, bit [1:0] resp, bit known);
      if (m.status == 2) return;
      m.status = 2;
      m.fail_resp = resp;
      m.resp_known = known;
      foreach (m.vers[i]) begin
        m.vers[i].cancelled = 1;
        m.vers[i].pinned = 0;
      end
    endfunction

    function void finish_miss(fl_miss m);
      m.complete = 1;
      if (m.status == 0) m.status = 1;
      foreach (m.vers[i]) m.vers[i].pinned = 0;
    endfunction

    // A fill is still owed by memory until its R, unless it may come from the
    // write-back buffer and no AR has been seen for it.
    function bit fill_owed(fl_miss f);
      return f.status != 2 && !f.r_seen && !(f.maybe_wbb && !f.ar_seen);
    endfunction

    // a miss answered with no memory read took or copied a buffered line
    function bit from_buffer(fl_miss f);
      return f.maybe_wbb && !f.ar_seen && f.status != 2;
    endfunction

    // busy ways as reported by the record
    function void take_busy(fl_mon_ev e, fl_set st);
      for (int w = 0; w < st.ways; w++) begin
        fl_miss f = st.fill[w];
        if (st.lost[w]) continue;
        if (f != null && f.complete) begin
          st.fill[w] = null;
          f = null;
        end
        if (e.busy[w]) begin
          if (f == null) error($sformatf("%s: way %0d reported busy, but no fill is outstanding in it", where(e), w));
          continue;
        end
        if (f == null) continue;
        if (fill_owed(f)) begin
          error($sformatf(
                "%s: way %0d reported free, but the fill of line 0x%0h has not returned from memory", where(e), w, f.la
                ));
          continue;
        end
        // a failed fill stays until its fill-side update has invalidated the way
        if (f.status == 2 && st.valid[w] && st.la[w] == f.la) continue;
        // a line taken from the write-back buffer keeps the poison of its words,
        // and whether the reads answered from it are logged is left open
        if (from_buffer(f) && f.wbb_poison != 0) begin
          if (!f.full_merged) st.poison[w] = f.wbb_poison;
          if (f.reads > 0) log_error(e.slice, LOG_DATA_UE, e.set, 16'h1 << w, f.la, 0, 0, 0, f.reads, 0, e.cycle);
          poison_takeovers++;
        end
        finish_miss(f);
        st.fill[w] = null;
      end
    endfunction

    // replacement

    function int rrip(fl_set st, bit [15:0] cand, bit [31:0] h, output bit [31:0] hn);
      int m = 0;
      hn = h;
      if (cand == 0) return -1;
      for (int w = 0; w < st.ways; w++) if (cand[w] && !st.valid[w]) return w;
      for (int w = 0; w < st.ways; w++) if (cand[w] && h[2*w+:2] > m) m = h[2*w+:2];
      if (m < 3) for (int w = 0; w < st.ways; w++) if (cand[w]) hn[2*w+:2] = 2'(int'(h[2*w+:2]) + 3 - m);
      for (int w = 0; w < st.ways; w++) if (cand[w] && hn[2*w+:2] == 3) return w;
      return -1;
    endfunction

    pred_t preds[$];

    function void predict_victims(fl_set st, fl_mon_ev e);
      preds.delete();
      part_variants(e.part, e.cycle);
      foreach (variants[vi]) begin
        bit [15:0] cand = 0;
        for (int w = 0; w < st.ways; w++)
        if (variants[vi].ways[w] && !st.retained[w] && !st.lost[w] && !e.busy[w]) cand[w] = 1'b1;
        foreach (st.rrpv[hi]) begin
          pred_t p;
          p.victim  = rrip(st, cand, st.rrpv[hi], p.h);
          p.variant = vi;
          preds.push_back(p);
        end
      end
    endfunction

    function string pred_list();
      int seen[int];
      string s = "";
      foreach (preds[i])
      if (!seen.exists(preds[i].victim)) begin
        seen[preds[i].victim] = 1;
        s = {s, (s == "") ? "" : "/", (preds[i].victim < 0) ? "none" : $sformatf("%0d", preds[i].victim)};
      end
      return s;
    endfunction

    function bit can_noalloc();
      foreach (preds[i]) if (preds[i].victim < 0) return 1;
      return 0;
    endfunction

    function bit can_alloc();
      foreach (preds[i]) if (preds[i].victim >= 0) return 1;
      return 0;
    endfunction

    // commits

    function void commit(fl_mon_ev e);
      fl_set st;
      int set;
      bit scrub_step;
      bit named_set;
      bit [15:0] tag_ce;
      bit [15:0] lost_fresh;
      thr_flush(e.slice, e.cycle);
      if (e.slice < 0 || e.slice >= cfg.slices) begin
        error($sformatf("commit record with slice %0d", e.slice));
        return;
      end
      commits++;

      // the events of one cycle are netted, then the count is held in range
      if (e.cycle != occ_cycle[e.slice]) begin
        for (int p = 0; p < cfg.parts; p++) occupancy[e.slice][p] = occupancy_now(e.slice, p);
        occ_cycle[e.slice] = e.cycle;
      end
      if (log_commits) commit_log.push_back(e);
      if (e.out == MOUT_REFUSE) begin
        if (e.src == MSRC_PREFETCH) token_note(e, 0, 0);
        refusals++;
        tag_detect(e.slice, e.set, 1, e.cycle);
        return;
      end
      e.addr &= cfg.la_mask();
      if (e.set < 0 || e.set >= cfg.sets) begin
        error($sformatf("%s: set %0d", where(e), e.set));
        return;
      end
      // scrub, set/way, partition and whole-cache steps name their set, and
      // the address of an invalid way carries no meaning
      scrub_step = e.src == MSRC_MAINT && e.mop == MOP_SCRUB_SET;
      named_set = e.src == MSRC_MAINT && !(e.mop >= MOP_CLEAN_ADDR && e.mop <= MOP_CINV_ADDR);
      if (named_set) set = e.set;
      else begin
        set = cfg.set_of(e.addr);
        if (set != e.set) error($sformatf("%s: record names set %0d, line hashes to set %0d", where(e), e.set, set));
        if (cfg.slice_of(e.addr) != e.slice)
          error($sformatf("%s: line hashes to slice %0d", where(e), cfg.slice_of(e.addr)));
      end
      if ((set & 1) != e.pipe) error($sformatf("%s: set %0d committed in pipe %0d", where(e), set, e.pipe));
      st = get_set(e.slice, set);
      tag_ce = st.tag_ce;
      lost_fresh = st.lost_mask() & ~st.lost_logged;
      if (scrub_step && st.rstate_bad) rstate_scrub_resets++;
      tag_detect(e.slice, set, 0, e.cycle);
      take_busy(e, st);
      if (pf_quiet) pf_before(e, st);
      case (e.src)
        MSRC_READ, MSRC_WRITE: demand(e, st);
        MSRC_PREFETCH: prefetch(e, st);
        MSRC_MAINT:
        if (scrub_step) scrub(e, st, set, tag_ce, lost_fresh);
        else maint_step(e, st, set);
        MSRC_FILLUPD: fill_update(e, st);
        default: error($sformatf("%s: unknown source", where(e)));
      endcase
      if (pf_quiet) pf_after(e, st);
      if (log_allocs) log_alloc(e);
    endfunction

    function void count_event(int slice, int part, int k);
      model_ev[slice][k]++;
      if (part >= 0) model_ev_part[slice][part][k]++;
    endfunction

    function void thr_add(int slice, int part, int k);
      if (thr[slice][part].cnt[k] < 16'hFFFF) begin
        thr[slice][part].cnt[k]++;
        if (now < thr[slice][part].loose_until) begin
          thr[slice][part].maybe[k]++;
          if (!thr[slice][part].unsync) thr_unsynced++;
          thr[slice][part].unsync = 1;
          thr_doubt(slice, part, thr[slice][part].loose_until);
          // the event may belong to the interval that closed at the write
          for (int i = 0; i < thr_exp[slice].size(); i++) if (thr_exp[slice][i].part == part) thr_exp[slice][i].loose = 1;
        end
      end
    endfunction

    function void demand(fl_mon_ev e, fl_set st);
      int w = st.find(e.addr);
      bit wr = (e.src == MSRC_WRITE);
      fl_line l = line(e.addr);
      fl_wreq wq;
      bit full;

      // writes take their data in AW order of the line
      if (wr) begin
        if (l.wr_pend.size() > 0 && l.wr_pend[0].part == e.part && l.wr_pend[0].slice == e.slice)
          wq = l.wr_pend.pop_front();
        full = (wq != null) ? (wq.strb == '1) : (e.out == MOUT_FULLWRITE);
      end

      if (w >= 0) begin
        bit b = e.busy[w];
        if (e.out != (b ? MOUT_MERGE : MOUT_HIT)) begin
          error($sformatf(
                "%s: observed %s, expected %s (line in way %0d, %s)",
                where(
                    e
                ),
                outcome_name(
                    e.out
                ),
                b ? "MERGE" : "HIT",
                w,
                b ? "reported busy" : "reported free"
                ));
          return;
        end
        if (e.way != w) error($sformatf("%s: hit in way %0d, expected way %0d", where(e), e.way, w));
        if (!b && st.fill[w] == null && !(wr && full)) data_read(e.slice, e.set, w, e.addr, 0, e.cycle);
        // a partial write rewrites the corrected row, a full one overwrites it
        if (wr && !b) begin
          st.ce_words[w] = 0;
          st.ce_maybe[w] = 0;
        end
        do_hit(e, st, w);
        if (wr) apply_write(e, l, wq, (st.fill[w] != null) ? st.fill[w] : null, 0);
        if (wr && full) st.poison[w] = 0;
        if (wr) begin
          st.dirty[w] = 1;
          st.dirty_unknown[w] = 0;
        end
        if (!wr)
          add_read(e, l, (st.poison[w] != 0 && st.fill[w] == null) ? 1 : (st.fill[w] != null) ? 2 : 0, st.fill[w]);
        return;
      end

      // miss
      if (st.any_lost() || e.out == MOUT_ERROR) begin
        if (e.out != MOUT_ERROR || !st.any_lost()) begin
          error($sformatf(
                "%s: observed %s, expected %s",
                where(
                    e
                ),
                outcome_name(
                    e.out
                ),
                st.any_lost() ? "ERROR (lost way in set)" : "a miss outcome (no lost way)"
                ));
          return;
        end
        count_miss(e);
        if (wr) apply_write(e, l, wq, null, 1);
        else add_read(e, l, 1, null);
        return;
      end

      if (e.out == MOUT_MERGE) begin
        if (l.miss == null || l.miss.way >= 0 || l.miss.complete || l.miss.slice != e.slice) begin
          error($sformatf(
                "%s: observed MERGE, but the line is neither in the tags nor waiting on a no-allocate read", where(e)));
          return;
        end
        count_miss(e);
        if (wr) begin
          line_t d;
          strb_t unknown;
          apply_write(e, l, wq, l.miss, 0);
          l.value_at(l.head(), d, unknown);
          expect_write(e.addr, d, unknown, (wq != null) ? wq.strb : '0, 0, 0, "write joined to a no-allocate read");
        end else add_read(e, l, 2, l.miss);
        return;
      end

      predict_victims(st, e);
      if (e.out == MOUT_NOALLOC) begin
        if (!can_noalloc()) begin
          error($sformatf("%s: observed NOALLOC, model expects victim way %s", where(e), pred_list()));
          return;
        end
        count_miss(e);
        if (wr) begin
          apply_write(e, l, wq, null, 0);
          l.wb_pushed++;
          if (wq != null) expect_write(e.addr, wq.data, 0, wq.strb, 1, 0, "no-allocate write");
          else expect_write(e.addr, '0, '1, 0, 0, 0, "no-allocate write the model was not told of");
        end else begin
          fl_miss m = new_miss(e, l, -1, 0);
          add_read(e, l, 2, m);
        end
        return;
      end
      if (e.out == MOUT_ALLOC || e.out == MOUT_FULLWRITE) begin
        int want = (wr && full) ? MOUT_FULLWRITE : MOUT_ALLOC;
        fl_miss m;
        if (e.out != want)
          error($sformatf("%s: observed %s, expected %s", where(e), outcome_name(e.out), outcome_name(want)));
        if (!allocate(e, st, 0)) return;
        count_miss(e);
        if (e.out == MOUT_ALLOC) begin
          m = new_miss(e, l, e.way, 0);
          st.fill[e.way] = m;
        end
        if (wr) begin
          apply_write(e, l, wq, m, 0);
          st.dirty[e.way] = 1;
          st.dirty_unknown[e.way] = 0;
        end else add_read(e, l, 2, m);
        return;
      end
      error($sformatf(
            "%s: observed %s for a miss, expected %s",
            where(
                e
            ),
            outcome_name(
                e.out
            ),
            can_alloc() ? $sformatf(
                "ALLOC in way %s", pred_list()
            ) : "NOALLOC"
            ));
    endfunction

    function void count_miss(fl_mon_ev e);
      stat_add(e.slice, e.part, 1);
      count_event(e.slice, e.part, TE_MISS);
    endfunction

    function void do_hit(fl_mon_ev e, fl_set st, int w);
      st.set_rrpv(w, 0);
      st.accessed[w] = 1;
      stat_add(e.slice, e.part, 0);
      count_event(e.slice, e.part, TE_HIT);
      thr_add(e.slice, e.part, 1);
      if (st.prefetched[w]) begin
        st.prefetched[w] = 0;
        stat_add(e.slice, st.owner[w], 3);
        count_event(e.slice, -1, TE_PF_USED);
        thr_add(e.slice, st.owner[w], 4);
      end
    endfunction

    function fl_miss new_miss(fl_mon_ev e, fl_line l, int way, bit prefetch);
      fl_miss m = new;
      m.slice = e.slice;
      m.la = e.addr;
      m.way = way;
      m.prefetch = prefetch;
      m.commit_cycle = e.cycle;
      m.maybe_wbb = (l.wb_pushed > l.wb_sent);
      if (m.maybe_wbb)
        foreach (l.wb_exp[i]) if (l.wb_exp[i].exact && l.wb_exp[i].strb == '1) m.wbb_poison = l.wb_exp[i].poison;
      l.miss = m;
      return m;
    endfunction

    function void add_read(fl_mon_ev e, fl_line l, int kind, fl_miss m);
      fl_rexp x;
      int owed = 0;

      // a commit with no issued read of its partition left over belongs to a read the model was not told of
      foreach (l.rd_req[i]) if (l.rd_req[i].part == e.part) owed++;
      foreach (l.rd_done[j]) if (l.rd_done[j].part == e.part) owed--;
      if (owed <= 0) return;

      x = new;
      x.part = e.part;
      x.seq = ++read_seq;
      x.ver = l.head();
      x.kind = kind;
      x.miss = m;
      x.cycle = e.cycle;
      if (m != null) begin
        m.reads++;
        x.after_full = m.full_merged;
      end
      if (kind == 2 && m == null) x.kind = 0;
      l.rd_done.push_back(x);
    endfunction

    // error: the write is answered SLVERR and changes nothing
    function void apply_write(fl_mon_ev e, fl_line l, fl_wreq wq, fl_miss m, bit err);
      fl_ver v;
      if (wq == null) begin
        if (!err) v = l.add('0, '1, 1);
      end else if (!err) v = l.add(wq.data, wq.strb, 0);
      if (wq != null && !err && wq.strb == '1 && m != null && !m.complete) m.full_merged = 1;
      if (v != null && m != null && !m.complete) begin
        v.pinned = 1;
        m.vers.push_back(v);
        if (m.status == 2) v.cancelled = 1;
      end
      if (wq != null) begin
        wq.kind = err ? 1 : (m != null && !m.complete) ? 2 : 0;
        wq.miss = m;
        l.wr_done.push_back(wq);
      end
    endfunction

    // checks the victim and adoption of an allocation and installs the line
    function bit allocate(fl_mon_ev e, fl_set st, bit prefetch);
      int v = e.way;
      bit [31:0] keep[$];
      int keep_var[$];
      bit adopt;
      part_cfg_t kv[$];
      fl_line l = line(e.addr);

      if (v < 0 || v >= st.ways) begin
        error($sformatf("%s: allocation in way %0d", where(e), v));
        return 0;
      end
      foreach (preds[i])
      if (preds[i].victim == v) begin
        keep.push_back(preds[i].h);
        keep_var.push_back(preds[i].variant);
      end
      if (preds.size() > st.rrpv.size() * variants.size()) ambiguous_victims++;
      if (keep.size() == 0) begin
        error($sformatf("%s: victim way %0d, expected way %s (RRPV %s)", where(e), v, pred_list(), st.rrpv_str()));
        keep = st.rrpv;
        foreach (keep[i]) keep_var.push_back(0);
      end
      foreach (keep_var[i]) kv.push_back(variants[keep_var[i]]);

      // victim fields
      if (e.vvalid != (st.valid[v] && !st.lost[v]))
        error($sformatf("%s: victim valid %0b, expected %0b", where(e), e.vvalid, st.valid[v]));
      else if (st.valid[v]) begin
        if (e.vaddr != st.la[v]) error($sformatf("%s: victim line 0x%0h, expected 0x%0h", where(e), e.vaddr, st.la[v]));
        if (e.vpart != st.owner[v])
          error($sformatf("%s: victim owner %0d, expected %0d", where(e), e.vpart, st.owner[v]));
        if (!st.dirty_unknown[v] && e.vdirty != st.dirty[v])
          error($sformatf("%s: victim dirty %0b, expected %0b", where(e), e.vdirty, st.dirty[v]));
      end

      // adoption, before the set changes
      adopt = adoption(e, st, v, prefetch, kv);

      // eviction
      if (st.valid[v] && !st.lost[v]) begin
        int o = st.owner[v];
        bit dirty = st.dirty_unknown[v] ? e.vdirty : st.dirty[v];
        thr_add(e.slice, e.part, 0);
        if (st.accessed[v]) begin
          thr_add(e.slice, o, 2);
          count_event(e.slice, -1, TE_VTOUCHED);
        end
        if (st.prefetched[v]) begin
          stat_add(e.slice, o, 4);
          count_event(e.slice, -1, TE_VUNUSED);
        end
        count_event(e.slice, -1, TE_EVICT);
        occupancy[e.slice][o]--;
        // a line installed dirty from the write-back buffer cancelled that entry
        if (st.dirty_unknown[v] && dirty) begin
          fl_line vl = line(st.la[v]);
          vl.wb_pushed--;
        end
        if (dirty) begin
          data_read(e.slice, e.set, v, st.la[v], 1, e.cycle);
          write_back(st, v, "eviction");
        end
      end

      // install
      foreach (keep[i]) keep[i][2*v+:2] = prefetch ? (kv[i].near ? 2'd2 : 2'd3) : 2'd2;
      st.rrpv = keep;
      st.unique_hyps();
      st.valid[v] = 1;
      st.la[v] = e.addr;
      st.owner[v] = e.part;
      st.retained[v] = adopt;
      st.accessed[v] = 0;
      st.prefetched[v] = prefetch;
      st.dirty[v] = 0;
      st.dirty_unknown[v] = l.wb_pushed > l.wb_sent && e.out == MOUT_ALLOC;
      st.clear_data_errors(v);
      st.lost[v] = 0;
      st.fill[v] = null;
      st.born[v] = e.cycle;
      occupancy[e.slice][e.part]++;
      count_event(e.slice, e.part, TE_ALLOC);
      if (adopt) count_event(e.slice, -1, TE_RETAIN);
      return 1;
    endfunction

    function void write_back(fl_set st, int w, string cause);
      fl_line l = line(st.la[w]);
      strb_t  s = 0;
      line_t  d;
      strb_t  unknown;
      l.wb_pushed++;
      for (int k = 0; k < 8; k++) if (st.poison[w][k]) s[k*8+:8] = 8'hFF;
      if (s != 0) make_unknown(st.la[w], s);
      l.value_at(l.head(), d, unknown);
      expect_write(st.la[w], d, unknown, '1, 1, st.poison[w], cause);
    endfunction

    function bit adoption(fl_mon_ev e, fl_set st, int v, bit prefetch, part_cfg_t kv[$]);
      fl_lfsr lf = lfsr[e.slice][e.pipe];
      bit [15:0] next_state[$];
      bit next_seed[$];
      bit cand_any = 0;
      bit cand_all = 1;
      bit ok = 0;
      if (prefetch) begin
        if (e.retained) error($sformatf("%s: prefetch allocation adopted", where(e)));
        return 0;
      end
      lf.settle(e.cycle);
      foreach (kv[i]) begin
        int r = 0;
        bit other = 0;
        bit cand;
        for (int w = 0; w < st.ways; w++) begin
          if (st.valid[w] && !st.lost[w] && st.owner[w] == e.part && st.retained[w]) r++;
          if (w != v && kv[i].ways[w] && !st.retained[w] && !st.lost[w]) other = 1;
        end
        cand = (r < kv[i].quota) && other;
        cand_any |= cand;
        cand_all &= cand;
        foreach (lf.state[j]) begin
          bit [15:0] s = cand ? lfsr_next(lf.state[j]) : lf.state[j];
          bit a = cand && (kv[i].mode == 0 || (kv[i].mode == 1 && s[0]) || (kv[i].mode == 2 && s[1:0] == 2'b11));
          if (a == e.retained) begin
            ok = 1;
            next_state.push_back(s);
            next_seed.push_back(lf.from_seed[j]);
          end
        end
      end
      if (!ok) begin
        error($sformatf("%s: adopted %0b, expected %0b (LFSR %0h)", where(e), e.retained, !e.retained, lf.state[0]));
        return e.retained;
      end
      lf.state.delete();
      lf.from_seed.delete();
      foreach (next_state[i]) lf.add(next_state[i], next_seed[i]);
      // a register write in flight leaves the step open when the variants differ
      if (cand_any) count_event(e.slice, -1, TE_LFSR);
      if (cand_any && !cand_all) model_ev_maybe[e.slice][TE_LFSR]++;
      if (cand_any && lf.deadline != 0 && e.cycle < lf.deadline) lf.add(lf.seed, 1);
      return e.retained;
    endfunction

    function void prefetch(fl_mon_ev e, fl_set st);
      fl_line l = line(e.addr);
      bit must_drop;
      // the MSHR of a no-allocate read may be freed once its memory R is back,
      // or once it has copied a buffered line, which needs no memory read
      must_drop = (st.find(e.addr) >= 0) || st.any_lost() ||
          (l.miss != null && !l.miss.complete && l.miss.status == 0 && !l.miss.r_seen && l.miss.way < 0 &&
           l.miss.slice == e.slice && !from_buffer(l.miss));
      if (must_drop) begin
        token_note(e, 1, 0);
        if (e.out != MOUT_DROP) error($sformatf("%s: observed %s, expected DROP", where(e), outcome_name(e.out)));
        return;
      end
      predict_victims(st, e);
      token_note(e, 0, can_alloc());
      if (e.out == MOUT_DROP) return;
      if (e.out != MOUT_ALLOC || !can_alloc()) begin
        error($sformatf(
              "%s: observed %s, expected %s",
              where(
                  e
              ),
              outcome_name(
                  e.out
              ),
              can_alloc() ? "ALLOC or DROP" : "DROP (no candidate way)"
              ));
        return;
      end
      if (!allocate(e, st, 1)) return;
      st.fill[e.way] = new_miss(e, l, e.way, 1);
      thr_add(e.slice, e.part, 3);
      stat_add(e.slice, e.part, 2);
      count_event(e.slice, e.part, TE_PF_ISSUE);
      take_token(e);
    endfunction

    function void take_token(fl_mon_ev e);
      part_cfg_t c = pcfg(e.part);
      longint idx;
      int limit;
      if (e.cycle < preg_deadline[e.part]) return;
      idx = (e.cycle - tok_anchor[e.slice][e.part]) / c.pf_p;
      if (idx != tok_window[e.slice][e.part]) begin
        tok_window[e.slice][e.part] = idx;
        tok_count[e.slice][e.part]  = 0;
      end
      tok_count[e.slice][e.part]++;
      limit = (c.pf_n == 0) ? 0 : c.pf_n + 2 * (REG_WINDOW + SLACK);
      if (tok_count[e.slice][e.part] > limit)
        error($sformatf(
              "%s: prefetch allocation %0d in one window of %0d cycles, PF_TOKENS N is %0d",
              where(
                  e
              ),
              tok_count[e.slice][e.part],
              c.pf_p,
              c.pf_n
              ));
    endfunction

    function void token_note(fl_mon_ev e, bit drop_due, bit can);
      token_probe_t t;
      longint anchor;
      if (e.part != token_part) return;
      anchor = tok_anchor[e.slice][e.part];
      t.cycle = e.cycle;
      t.slice = e.slice;
      t.pipe = e.pipe;
      t.addr = e.addr & cfg.la_mask();
      t.out = e.out;
      t.window = (e.cycle < anchor) ? -1 : (e.cycle - anchor) / pcfg(e.part).pf_p;
      t.drop_due = drop_due;
      t.can_alloc = can;
      token_log.push_back(t);
    endfunction

    // tokens of token_part spent in commit order, window by window, since the last PF_TOKENS write;
    // either pipe may take the token in a cycle, so the probes of one cycle are judged together
    function void token_judge();
      int n = pcfg(token_part).pf_n;
      for (int s = 0; s < cfg.slices; s++) begin
        token_probe_t list[$];
        int i = 0;
        foreach (token_log[k]) if (token_log[k].slice == s && token_log[k].window >= 0) list.push_back(token_log[k]);
        while (i < list.size()) begin
          longint w = list[i].window;
          int spent = 0;
          int first = i;
          int last = i;
          bit [1:0] pipes = 0;
          longint first_alloc = -1;
          int alloc_pipe = -1;
          while (last < list.size() && list[last].window == w) last++;
          for (int j = first; j < last;) begin
            int k = j;
            int allocs = 0;
            while (k < last && list[k].cycle == list[j].cycle) begin
              if (list[k].out == MOUT_ALLOC) allocs++;
              k++;
            end
            if (spent + allocs > n) begin
              token_over += spent + allocs - n;
              error($sformatf("slice %0d cycle %0d: %0d prefetch allocations of partition %0d in window %0d, PF_TOKENS N is %0d",
                              s, list[j].cycle, spent + allocs, token_part, w, n));
            end
            for (int m = j; m < k; m++) begin
              token_probe_t t = list[m];
              int left = n - spent - (allocs - (t.out == MOUT_ALLOC));
              pipes[t.pipe] = 1'b1;
              case (t.out)
                MOUT_ALLOC: begin
                  longint offset = t.cycle - tok_anchor[s][token_part] - w * pcfg(token_part).pf_p;
                  token_allocs++;
                  if (token_first_offset < 0 || offset < token_first_offset) token_first_offset = offset;
                  if (offset > token_last_offset) token_last_offset = offset;
                  if (first_alloc < 0) begin
                    first_alloc = t.cycle;
                    alloc_pipe = t.pipe;
                  end
                end
                MOUT_REFUSE: begin
                  token_back++;
                  if (left > 0) token_back_with_token++;
                end
                default: begin
                  token_dropped++;
                  if (!t.drop_due && t.can_alloc && left > 0) token_drop_with_token++;
                  if (!t.drop_due && t.can_alloc && left <= 0) begin
                    bit again = 0;
                    token_drop_dry++;
                    foreach (token_log[q]) if (token_log[q].slice == s && token_log[q].addr == t.addr && token_log[q].cycle > t.cycle) again = 1;
                    if (!again)
                      error($sformatf("slice %0d pipe %0d cycle %0d: probe of line 0x%0h of partition %0d without a token was dropped and never probed again",
                                      s, t.pipe, t.cycle, t.addr << 6, token_part));
                  end
                end
              endcase
            end
            spent += allocs;
            j = k;
          end
          token_windows++;
          if (pipes == 2'b11) token_windows_both++;
          if (first_alloc >= 0)
            for (int j = first; j < last; j++)
            if (list[j].pipe != alloc_pipe && list[j].cycle >= first_alloc - 2 && list[j].cycle <= first_alloc + 2) begin
              token_contested++;
              break;
            end
          i = last;
        end
      end
      token_log.delete();
    endfunction

    function void invalidate(int slice, fl_set st, int w);
      if (!st.lost[w]) occupancy[slice][st.owner[w]]--;
      st.valid[w] = 0;
      st.retained[w] = 0;
      st.lost[w] = 0;
      st.fill[w] = null;
      st.dirty[w] = 0;
      st.dirty_unknown[w] = 0;
      st.clear_data_errors(w);
    endfunction

    function void maint_step(fl_mon_ev e, fl_set st, int set);
      int w = e.way;
      int scope = maint_op[3:2];
      int act = maint_op[1:0];
      bit rel = (maint_op == 4'h8);
      if (e.out != MOUT_MAINT) begin
        error($sformatf("%s: observed %s for a maintenance step", where(e), outcome_name(e.out)));
        return;
      end
      if (!maint_active) begin
        error($sformatf("%s: maintenance step of type %0d while no command runs", where(e), e.mop));
        return;
      end
      if (e.mop != walk_mop())
        error($sformatf("%s: step of type %0d during command 0x%0h, expected type %0d", where(e), e.mop, maint_op,
                        walk_mop()));
      if (scope == 0) begin
        if (e.addr < maint_first || e.addr >= maint_end) begin
          error($sformatf("%s: range step outside [0x%0h, 0x%0h)", where(e), maint_first, maint_end));
          return;
        end
        w = st.find(e.addr);
        if (w < 0) return;
        if (e.way != w) error($sformatf("%s: range step in way %0d, line is in way %0d", where(e), e.way, w));
      end else if (w < 0 || w >= st.ways) begin
        error($sformatf("%s: maintenance step in way %0d", where(e), w));
        return;
      end
      if (scope == 1 && (w != maint_way || set != maint_set))
        error(
            $sformatf(
            "%s: set/way step at set %0d way %0d, command names set %0d way %0d", where(e), set, w, maint_set, maint_way
            ));

      if (st.lost[w]) begin
        if ((scope == 1 || scope == 3) && act[1]) begin
          st.lost[w] = 0;
          st.valid[w] = 0;
          st.retained[w] = 0;
          st.fill[w] = null;
        end
        return;
      end
      if (!st.valid[w]) return;
      if (e.vvalid != 1 || e.vaddr != st.la[w] || e.vpart != st.owner[w] ||
          (!st.dirty_unknown[w] && e.vdirty != st.dirty[w]))
        error($sformatf(
              "%s: step reports way %0d as valid %0b line 0x%0h owner %0d dirty %0b, model has line 0x%0h owner %0d dirty %0b",
              where(
                  e
              ),
              w,
              e.vvalid,
              e.vaddr,
              e.vpart,
              e.vdirty,
              st.la[w],
              st.owner[w],
              st.dirty[w]
              ));
      if (scope == 2 && st.owner[w] != maint_part) return;
      // a release changes no data, so one on a way whose fill is in flight ends as if repeated after it
      if (rel) begin
        st.retained[w] = 0;
        return;
      end
      if (e.busy[w]) begin
        error($sformatf("%s: maintenance step on way %0d whose fill is in flight", where(e), w));
        return;
      end
      if (st.dirty_unknown[w]) begin
        st.dirty[w] = e.vdirty;
        st.dirty_unknown[w] = 0;
      end
      if (act[0] && st.dirty[w]) begin
        data_read(e.slice, set, w, st.la[w], 1, e.cycle);
        write_back(st, w, "maintenance clean");
      end
      else if (act == 2 && st.dirty[w]) make_unknown(st.la[w]);
      st.dirty[w] = 0;
      if (act[1]) invalidate(e.slice, st, w);
    endfunction

    // the step type a command walks with: address steps for a range, way steps
    // for the other scopes and their own type for a release
    function int walk_mop();
      if (maint_op == 4'h8) return MOP_RELEASE_WAY;
      if (maint_op[3:2] == 2'd0) return int'(MOP_CLEAN_ADDR) + int'(maint_op[1:0]) - 1;
      return int'(MOP_CLEAN_WAY) + int'(maint_op[1:0]) - 1;
    endfunction

    function void scrub_found(int kind);
      scrub_finds[kind]++;
      if (maint_active) scrub_finds_maint[kind]++;
    endfunction

    // Every commit rewrites a correctable tag row, so the tag finds of a
    // scrub step were logged by tag_detect. The step also reads the data row
    // of the way it names, unless that way is invalid, lost or busy, and
    // writes back every corrected word.
    function void scrub(fl_mon_ev e, fl_set st, int set, bit [15:0] tag_ce, bit [15:0] lost_fresh);
      int w = e.way;
      int pipe = set & 1;
      if (e.out != MOUT_MAINT) begin
        error($sformatf("%s: observed %s for a scrub step", where(e), outcome_name(e.out)));
        return;
      end
      scrub_steps++;
      if (!scrub_since_reset) error($sformatf("%s: scrub step, but SCRUB was not written since the reset", where(e)));
      if (scrub_last[e.slice][pipe] >= 0 && set != scrub_last[e.slice][pipe] &&
          set != (scrub_last[e.slice][pipe] + 2) % cfg.sets)
        error($sformatf("%s: scrub step at set %0d after set %0d", where(e), set, scrub_last[e.slice][pipe]));
      scrub_last[e.slice][pipe] = set;
      if (tag_ce != 0) scrub_found(SCRUB_TAG_CE);
      if (lost_fresh != 0) scrub_found(SCRUB_TAG_UE);
      if (w < 0 || w >= st.ways) begin
        error($sformatf("%s: scrub step in way %0d", where(e), w));
        return;
      end
      if (st.lost[w]) return;
      if (e.vvalid != st.valid[w] || (st.valid[w] && (e.vaddr != st.la[w] || e.vpart != st.owner[w] ||
                                                     (!st.dirty_unknown[w] && e.vdirty != st.dirty[w]))))
        error($sformatf(
              "%s: scrub step reports way %0d as valid %0b line 0x%0h owner %0d dirty %0b, model has valid %0b line 0x%0h owner %0d dirty %0b",
              where(e), w, e.vvalid, e.vaddr, e.vpart, e.vdirty, st.valid[w], st.la[w], st.owner[w], st.dirty[w]));
      // a way whose fill failed holds no data until its fill-side update has invalidated it
      if (!st.valid[w] || e.busy[w] || st.fill[w] != null) return;
      if (st.poison[w] != 0) scrub_found(SCRUB_DATA_UE);
      if (st.ce_words[w] != 0) scrub_found(SCRUB_DATA_CE);
      data_read(e.slice, set, w, st.la[w], 0, e.cycle);
      st.ce_words[w] = 0;
      st.ce_maybe[w] = 0;
    endfunction

    // a fill-side update on a way whose fill failed leaves it invalid; other
    // updates (corrections) change nothing
    function void fill_update(fl_mon_ev e, fl_set st);
      int w = e.way;
      fl_miss f;
      if (w < 0 || w >= st.ways) begin
        error($sformatf("%s: fill-side update in way %0d", where(e), w));
        return;
      end
      f = st.fill[w];
      if (f == null || f.complete || f.status == 1 || !st.valid[w] || st.la[w] != e.addr) return;
      fail_miss(f, R_SLVERR, 0);
      invalidate(e.slice, st, w);
      // the way may stay busy while the failed targets are answered
      st.fill[w] = f;
      lines[e.addr].miss = null;
    endfunction

    // tag events

    function void tag_events(fl_mon_ev e);
      int map[TE_N];
      map = '{
          TE_HIT,
          TE_MISS,
          TE_PF_ISSUE,
          TE_PF_USED,
          TE_ALLOC,
          TE_EVICT,
          TE_VTOUCHED,
          TE_VUNUSED,
          TE_RETAIN,
          TE_LFSR
      };
      foreach (map[i])
      if (e.flags[i]) begin
        mon_ev[e.slice][map[i]]++;
        if (e.part >= 0 && e.part < cfg.parts) mon_ev_part[e.slice][e.part][map[i]]++;
      end
    endfunction

    // throttle

    function void thr_restart(int p);
      part_cfg_t c = pcfg(p);
      for (int s = 0; s < cfg.slices; s++) begin
        fl_thr_exp keep[$];
        thr[s][p].cnt   = '{default: 0};
        thr[s][p].maybe = '{default: 0};
        thr[s][p].loose_until = now + 1 + REG_WINDOW + SLACK;
        thr[s][p].level = c.level;
        thr[s][p].prev  = 0;
        thr[s][p].max   = 0;
        thr[s][p].raw_known = 0;
        thr[s][p].unsync = 0;
        for (int i = 0; i < thr_exp[s].size(); i++)
        if (thr_exp[s][i].part == p) thr_discard[s][p]++;
        else keep.push_back(thr_exp[s][i]);
        thr_exp[s] = keep;
      end
    endfunction

    // one step of doubt per register window that freed the close points
    function void thr_doubt(int slice, int p, longint window_end);
      if (thr[slice][p].doubt_window == window_end) return;
      thr[slice][p].doubt_window = window_end;
      thr[slice][p].close_doubt++;
    endfunction

    // closes are decided after every event of their cycle has been counted
    function void thr_flush(int slice, longint cycle);
      if (slice < 0 || slice >= cfg.slices || cycle <= thr_cycle[slice]) return;
      for (int p = 0; p < cfg.parts; p++) begin
        part_cfg_t c = pcfg(p);
        int limit = (c.interval > cfg.interval_floor()) ? c.interval : cfg.interval_floor();
        bit close = thr[slice][p].cnt[0] >= limit;
        if (thr_cycle[slice] < preg_reg_deadline[p][5]) begin
          bit [31:0] regs[8] = preg[p];
          part_cfg_t o;
          int old_limit;
          regs[5] = preg_old[p][5];
          o = decode(regs);
          old_limit = (o.interval > cfg.interval_floor()) ? o.interval : cfg.interval_floor();
          if ((thr[slice][p].cnt[0] >= old_limit) != close) begin
            if (!thr[slice][p].unsync) thr_unsynced++;
            thr[slice][p].unsync = 1;
            thr_doubt(slice, p, preg_reg_deadline[p][5]);
          end
        end
        if (close) thr_close(slice, p, thr_cycle[slice]);
      end
      thr_cycle[slice] = cycle;
    endfunction

    function void thr_close(int slice, int p, longint cycle);
      fl_thr_state t = thr[slice][p];
      part_cfg_t c = pcfg(p);
      fl_thr_exp x = new;
      int h = t.cnt[1];
      int tc = t.cnt[2];
      int i = t.cnt[3];
      int u = t.cnt[4];
      t.cnt = '{default: 0};
      t.maybe = '{default: 0};
      t.closes++;
      t.last_close = cycle;
      t.raw_known = 0;
      x.part   = p;
      x.policy = c.policy;
      x.cycle  = cycle;
      x.loose  = t.unsync;
      case (c.policy)
        0: begin
          longint raw;
          longint avg;
          if (tc == 0) raw = (h == 0) ? 0 : 16'hFFFF;
          else begin
            raw = (longint'(h) * 256) / tc;
            if (raw > 16'hFFFF) raw = 16'hFFFF;
          end
          avg = (raw + t.prev) >> 1;
          x.raw = int'(raw);
          x.avg = int'(avg);
          t.raw = int'(raw);
          t.raw_known = 1;
          x.phase = (avg * 100 <= longint'(t.max) * c.phase);
          if (x.phase) begin
            t.phases++;
            t.level = (t.level < 5) ? t.level + 1 : 5;
            t.prev  = int'(raw);
            t.max   = int'(raw);
          end else begin
            if (avg * 100 < longint'(t.prev) * (100 - c.drop)) t.level = (t.level > 0) ? t.level - 1 : 0;
            else t.level = (t.level < 5) ? t.level + 1 : 5;
            t.prev = int'(avg);
            if (avg > t.max) t.max = int'(avg);
          end
        end
        2: begin
          if (longint'(u) * 100 >= longint'(c.thresh) * i) t.level = (t.level < 5) ? t.level + 1 : 5;
          else t.level = (t.level > 0) ? t.level - 1 : 0;
        end
        default: t.level = c.level;
      endcase
      x.level = t.level;
      x.prev  = t.prev;
      x.max   = t.max;
      thr_exp[slice].push_back(x);
    endfunction

    function void thr_result(fl_mon_ev e);
      fl_thr_exp x;
      int idx = -1;
      string tag;
      thr_flush(e.slice, e.cycle);
      for (int i = 0; i < thr_exp[e.slice].size(); i++)
      if (thr_exp[e.slice][i].part == e.part) begin
        idx = i;
        break;
      end
      tag = $sformatf("slice %0d cycle %0d throttle part %0d", e.slice, e.cycle, e.part);
      if (e.part >= 0 && e.part < cfg.parts && thr[e.slice][e.part].unsync) begin
        // the design's level stands, so later triggers use its depth
        if (idx >= 0) thr_exp[e.slice].delete(idx);
        thr[e.slice][e.part].level = e.level;
        return;
      end
      if (idx < 0) begin
        if (e.part >= 0 && e.part < cfg.parts && thr_discard[e.slice][e.part] > 0) thr_discard[e.slice][e.part]--;
        else error($sformatf("%s: computation reported without an interval close", tag));
        return;
      end
      x = thr_exp[e.slice][idx];
      thr_exp[e.slice].delete(idx);
      if (x.loose) return;
      thr_checked++;
      if (e.cycle - x.cycle > 28 * cfg.parts + SLACK)
        error(
            $sformatf(
            "%s: result %0d cycles after the close at %0d, bound %0d", tag, e.cycle - x.cycle, x.cycle, 28 * cfg.parts
            ));
      if (e.level != x.level) error($sformatf("%s: level %0d, expected %0d", tag, e.level, x.level));
      if (x.policy == 0) begin
        if (e.raw != x.raw) error($sformatf("%s: raw %0d, expected %0d", tag, e.raw, x.raw));
        if (e.avg != x.avg && e.avg != x.prev)
          error($sformatf("%s: avg %0d, expected %0d (new prev %0d)", tag, e.avg, x.avg, x.prev));
        if (e.max != x.max) error($sformatf("%s: max %0d, expected %0d", tag, e.max, x.max));
        if (e.phase != x.phase) error($sformatf("%s: phase %0b, expected %0b", tag, e.phase, x.phase));
      end
    endfunction

    // prefetch streams

    function int pf_depth(int level);
      case (level)
        0: return 0;
        1: return 4;
        2: return 8;
        3: return 16;
        4: return 32;
        default: return 64;
      endcase
    endfunction

    function fl_pf_page pf_page(int slice, la_t page);
      if (!pf_pages.exists(page)) begin
        fl_pf_page pg = new;
        pg.slice = slice;
        pg.page = page;
        pf_pages[page] = pg;
      end
      return pf_pages[page];
    endfunction

    // in the tags, in an MSHR or in the write-back buffer, so a probe drops it
    function bit pf_present(int slice, la_t la);
      fl_set st = get_set(slice, cfg.set_of(la));
      fl_line l;
      if (st.find(la) >= 0) return 1;
      if (!lines.exists(la)) return 0;
      l = lines[la];
      if (l.miss != null && !l.miss.complete && l.miss.status != 2 && l.miss.slice == slice) return 1;
      return l.wb_pushed > l.wb_sent;
    endfunction

    // owed lines of a stream that is no longer tracked become optional
    function void pf_release(la_t page);
      fl_pf_page pg;
      if (!pf_pages.exists(page)) return;
      pg = pf_pages[page];
      pg.optional |= pg.owed;
      pg.owed = 0;
      pg.seen = 0;
    endfunction

    function void pf_trigger(int slice, la_t la, int part);
      la_t page = la >> 6;
      int i = int'(la & 63);
      int d = pf_depth(thr[slice][part].level);
      int k = -1;
      int target;
      fl_stream sm;
      fl_pf_page pg;
      for (int j = 0; j < streams[slice].size(); j++) if (streams[slice][j].valid && streams[slice][j].page == page) k = j;
      if (k < 0) begin
        for (int j = 0; j < streams[slice].size(); j++)
        if (k < 0 && !streams[slice][j].valid) k = j;
        if (k < 0) begin
          k = 0;
          for (int j = 0; j < streams[slice].size(); j++) if (streams[slice][j].stamp < streams[slice][k].stamp) k = j;
          pf_release(streams[slice][k].page);
        end
        sm = streams[slice][k];
        sm.valid = 1;
        sm.page = page;
        sm.next = i + 1;
        pf_release(page);
      end else begin
        sm = streams[slice][k];
        if (i + 1 > sm.next) sm.next = i + 1;
      end
      target = (i + d > 63) ? 63 : i + d;
      pg = pf_page(slice, page);

      // a lower target leaves lines the stream may already have issued
      for (int y = target + 1; y < 64; y++)
      if (pg.seen[y] && pg.owed[y]) begin
        pg.owed[y] = 0;
        pg.optional[y] = 1;
        pg.seen[y] = 0;
      end
      sm.target = target;
      sm.part = part;
      sm.stamp = ++pf_stamp;
      for (int y = sm.next; y <= target; y++)
      if (!pg.seen[y]) begin
        pg.seen[y] = 1;
        if (pf_present(slice, (page << 6) | la_t'(y))) pg.optional[y] = 1;
        else pg.owed[y] = 1;
      end
    endfunction

    function void pf_maint_range();
      foreach (streams[s, k]) begin
        fl_stream sm = streams[s][k];
        la_t first = sm.page << 6;
        if (sm.valid && first < maint_end && first + 64 > maint_first) begin
          sm.valid = 0;
          pf_release(sm.page);
        end
      end
    endfunction

    function void pf_before(fl_mon_ev e, fl_set st);
      pf_pre_way = -1;
      pf_pre_prefetched = 0;
      if (e.src != MSRC_READ && e.src != MSRC_WRITE) return;
      pf_pre_way = st.find(e.addr);
      if (pf_pre_way >= 0) pf_pre_prefetched = st.prefetched[pf_pre_way];
    endfunction

    function void pf_after(fl_mon_ev e, fl_set st);
      la_t page = e.addr >> 6;
      int y = int'(e.addr & 63);
      fl_pf_page pg = pf_pages.exists(page) ? pf_pages[page] : null;
      bit rd = (e.src == MSRC_READ);
      if (e.out == MOUT_REFUSE) return;
      if (e.src == MSRC_READ || e.src == MSRC_WRITE) begin
        if (pf_pre_way >= 0) begin
          if (pf_pre_prefetched && (e.out == MOUT_HIT || e.out == MOUT_MERGE)) pf_trigger(e.slice, e.addr, e.part);
          return;
        end
        // a demand miss that got there first
        if (pg != null && (e.out == MOUT_ALLOC || e.out == MOUT_FULLWRITE || e.out == MOUT_MERGE ||
                           (rd && e.out == MOUT_NOALLOC)) && (pg.owed[y] || pg.optional[y])) begin
          pg.owed[y] = 0;
          pg.optional[y] = 0;
          pg.by_demand[y] = 1;
        end
        if (rd && (e.out == MOUT_ALLOC || e.out == MOUT_NOALLOC || e.out == MOUT_MERGE || e.out == MOUT_ERROR))
          pf_trigger(e.slice, e.addr, e.part);
        return;
      end
      if (e.src != MSRC_PREFETCH) return;
      if (e.out == MOUT_DROP) begin
        if (pg == null) return;
        pg.dropped[y] = 1;
        // with the partition's quota at MSHRS the pool pauses the stream
        // before the quota binds, so only a dirty victim excuses the drop
        if (pg.owed[y] && !st.any_lost() && pcfg(e.part).mshr_max == cfg.mshrs && can_alloc()) begin
          bit dirty = 0;
          foreach (preds[i])
          if (preds[i].victim >= 0 && st.valid[preds[i].victim] && st.dirty[preds[i].victim]) dirty = 1;
          if (!dirty) begin
            pg.owed[y] = 0;
            pg.lost[y] = 1;
            error($sformatf("%s: probe of line %0d dropped with a clean victim and no quota reached", where(e), y));
          end
        end
        return;
      end
      if (e.out != MOUT_ALLOC) return;
      if (pg == null) pg = pf_page(e.slice, page);
      pg.observed[y] = 1;
      if (pg.owed[y]) begin
        pg.owed[y] = 0;
        pg.delivered[y] = 1;
      end else if (pg.optional[y]) pg.optional[y] = 0;
      else
        error($sformatf(
              "%s: prefetch allocation of line %0d of page 0x%0h, which no stream of the slice covers", where(e), y, page
              ));
      for (int k = 0; k < streams[e.slice].size(); k++)
      if (streams[e.slice][k].valid && streams[e.slice][k].page == page && streams[e.slice][k].part != e.part)
        error($sformatf("%s: prefetch owned by partition %0d, the stream's partition is %0d", where(e), e.part,
                        streams[e.slice][k].part));
    endfunction

    function void log_alloc(fl_mon_ev e);
      alloc_rec_t r;
      if (e.out != MOUT_ALLOC && e.out != MOUT_FULLWRITE) return;
      if (e.src != MSRC_READ && e.src != MSRC_WRITE && e.src != MSRC_PREFETCH) return;
      r.slice = e.slice;
      r.la = e.addr;
      r.set = e.set;
      r.way = e.way;
      r.part = e.part;
      r.prefetch = (e.src == MSRC_PREFETCH);
      r.vvalid = e.vvalid;
      r.vpart = e.vpart;
      r.cycle = e.cycle;
      alloc_log.push_back(r);
    endfunction

    // lines the streams owe once traffic has stopped; returns how many
    function int pf_check();
      int n = 0;
      foreach (pf_pages[a]) begin
        fl_pf_page pg = pf_pages[a];
        for (int y = 0; y < 64; y++)
        if (pg.owed[y]) begin
          n++;
          error($sformatf(
                "slice %0d page 0x%0h: line %0d was never allocated by the stream%s",
                pg.slice,
                pg.page,
                y,
                pg.dropped[y] ? " (its probe was dropped)" : ""
                ));
        end
      end
      return n;
    endfunction

    // lines the stream of a page is predicted to allocate, and those it did
    function bit [63:0] pf_predicted(la_t page);
      if (!pf_pages.exists(page)) return 0;
      return pf_pages[page].delivered | pf_pages[page].owed | pf_pages[page].lost;
    endfunction

    function bit [63:0] pf_observed(la_t page);
      if (!pf_pages.exists(page)) return 0;
      return pf_pages[page].observed;
    endfunction

    // queries

    // predicted value of a slice's partition counter register, by its offset
    function longint counter(int slice, int part, int offset);
      case (offset)
        'h00: return stat[slice][part][0];
        'h04: return stat[slice][part][1];
        'h08: return stat[slice][part][2];
        'h0C: return stat[slice][part][3];
        'h10: return stat[slice][part][4];
        'h14: return occupancy_now(slice, part);
        'h18: return thr[slice][part].level;
        default: return -1;
      endcase
    endfunction

    function int level(int slice, int part);
      return thr[slice][part].level;
    endfunction

    function int closes(int slice, int part);
      return thr[slice][part].closes;
    endfunction

    function int phase_count(int slice, int part);
      return thr[slice][part].phases;
    endfunction

    function longint last_close(int slice, int part);
      return thr[slice][part].last_close;
    endfunction

    // end of test

    function void report();
      longint pending_reads = 0;
      longint pending_writes = 0;
      string names[TE_N];
      names = '{"hit", "miss", "pf_issue", "pf_used", "alloc", "evict", "vtouched", "vunused", "retain", "lfsr_step"};
      for (int s = 0; s < cfg.slices; s++) begin
        thr_flush(s, now + 1);
        for (int i = 0; i < thr_exp[s].size(); i++)
        if (thr_exp[s][i].policy != 1 && !thr_exp[s][i].loose && !thr[s][thr_exp[s][i].part].unsync &&
            now - thr_exp[s][i].cycle > 28 * cfg.parts + SLACK)
          error($sformatf(
                "slice %0d throttle part %0d: interval closed at cycle %0d, no computation reported",
                s,
                thr_exp[s][i].part,
                thr_exp[s][i].cycle
                ));
        if (check_tag_events && commits > 0 && !in_reset)
          for (int k = 0; k < TE_N; k++) begin
            if (mon_ev[s][k] > model_ev[s][k] || mon_ev[s][k] < model_ev[s][k] - model_ev_maybe[s][k])
              error($sformatf(
                    "slice %0d: %0d %s events from the tag pipes, model counts %0d",
                    s,
                    mon_ev[s][k],
                    names[k],
                    model_ev[s][k]
                    ));
          end
        for (int p = 0; p < cfg.parts && check_tag_events && commits > 0 && !in_reset; p++)
        foreach (names[k])
        if ((k == TE_HIT || k == TE_MISS || k == TE_PF_ISSUE) && model_ev_part[s][p][k] != mon_ev_part[s][p][k])
          error($sformatf(
                "slice %0d part %0d: %0d %s events from the tag pipes, model counts %0d",
                s,
                p,
                mon_ev_part[s][p][k],
                names[k],
                model_ev_part[s][p][k]
                ));
      end
      foreach (lines[a]) begin
        fl_line l = lines[a];
        pending_reads += l.rd_done.size();
        foreach (l.rd_req[i]) if (l.rd_req[i].answered) pending_reads--;
        pending_writes += l.wr_done.size();
      end
      $display(
          "[model] %0d commits (%0d refused), %0d memory events, %0d reads checked, %0d throttle results, %0d throttles unsynchronized by register writes, %0d ambiguous victims, %0d errors",
          commits, refusals, mem_events, reads_checked, thr_checked, thr_unsynced, ambiguous_victims, n_errors);
      if (pending_reads + pending_writes > 0)
        $display("[model] %0d committed reads and %0d committed writes not answered", pending_reads, pending_writes);
`ifdef FL_NETLIST
      $display("[model] netlist: at most %0d read and %0d write line requests outstanding, %0d reads issued beside a write of the line without B, %0d reads answered with a write that had no B at their AR, %0d memory writes older than the line's newest version",
               netlist_reads_max, netlist_writes_max, netlist_reads_racing, netlist_reads_newer, netlist_mem_older);
`endif
      if (scrub_steps > 0)
        $display("[model] %0d scrub steps found %0d tag CE, %0d tag UE, %0d data CE and %0d data UE, %0d of them during a command",
                 scrub_steps, scrub_finds[SCRUB_TAG_CE], scrub_finds[SCRUB_TAG_UE], scrub_finds[SCRUB_DATA_CE],
                 scrub_finds[SCRUB_DATA_UE], scrub_finds_maint.sum());
      if (poison_takeovers > 0)
        $display("[model] %0d poisoned lines taken over from the write-back buffer", poison_takeovers);
      if (rstate_resets > 0)
        $display("[model] %0d replacement-state parity errors applied, %0d of them at a scrub step", rstate_resets,
                 rstate_scrub_resets);
    endfunction
  endclass

endpackage
