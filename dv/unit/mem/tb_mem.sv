`timescale 1ns / 1ps

module tb_mem;
  parameter integer BUILD = 1;

  `include "fl_params.vh"
  `include "fl_defs.vh"

  localparam int LINES = 12;
  localparam int WATCHDOG = 200000;
  localparam int HIGH_TEST = (WBBS >= 8) ? 6 : WBBS;
  localparam int LOW_TEST = (HIGH_TEST >= 6) ? 2 : 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic m_awvalid;
  logic m_awready;
  logic [MEM_ID_W-1:0] m_awid;
  logic [PA_W-1:0] m_awaddr;
  logic [7:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic m_wvalid;
  logic m_wready;
  logic [DATA_W-1:0] m_wdata;
  logic [STRB_W-1:0] m_wstrb;
  logic m_wlast;
  logic m_bvalid;
  logic m_bready;
  logic [MEM_ID_W-1:0] m_bid;
  logic [1:0] m_bresp;
  logic m_arvalid;
  logic m_arready;
  logic [MEM_ID_W-1:0] m_arid;
  logic [PA_W-1:0] m_araddr;
  logic [7:0] m_arlen;
  logic [2:0] m_arsize;
  logic [1:0] m_arburst;
  logic m_rvalid;
  logic m_rready;
  logic [MEM_ID_W-1:0] m_rid;
  logic [DATA_W-1:0] m_rdata;
  logic [1:0] m_rresp;
  logic m_rlast;
  logic msh_mrd_valid;
  logic mem_mrd_ready;
  logic [MSHR_W-1:0] msh_mrd_idx;
  logic [LA_W-1:0] msh_mrd_addr;
  logic msh_mrd_demand;
  logic mem_mrsp_valid;
  logic msh_mrsp_ready;
  logic [MSHR_W-1:0] mem_mrsp_idx;
  logic [DATA_W-1:0] mem_mrsp_data;
  logic [1:0] mem_mrsp_resp;
  logic wbb_mwr_valid;
  logic mem_mwr_ready;
  logic [LA_W-1:0] wbb_mwr_addr;
  logic [DATA_W-1:0] wbb_mwr_data;
  logic [STRB_W-1:0] wbb_mwr_strb;
  logic [PART_W-1:0] wbb_mwr_part;
  logic wbb_mwr_urgent;
  logic wbb_mwr_charged;
  logic wbb_mwr_snap;
  logic [WBB_CNT_W-1:0] wbb_count;
  logic mnt_drain;
  logic mnt_snap;
  logic [REG_W-1:0] csr_drain_cfg;
  logic mem_wb_done;
  logic [PART_W-1:0] mem_wb_done_part;
  logic mem_snap_busy;
  logic mem_err_valid;
  logic [ERR_W-1:0] mem_err_code;
  logic [LA_W-1:0] mem_err_info;

  fl_mem #(
      .BUILD(BUILD)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .m_awvalid(m_awvalid),
      .m_awready(m_awready),
      .m_awid(m_awid),
      .m_awaddr(m_awaddr),
      .m_awlen(m_awlen),
      .m_awsize(m_awsize),
      .m_awburst(m_awburst),
      .m_wvalid(m_wvalid),
      .m_wready(m_wready),
      .m_wdata(m_wdata),
      .m_wstrb(m_wstrb),
      .m_wlast(m_wlast),
      .m_bvalid(m_bvalid),
      .m_bready(m_bready),
      .m_bid(m_bid),
      .m_bresp(m_bresp),
      .m_arvalid(m_arvalid),
      .m_arready(m_arready),
      .m_arid(m_arid),
      .m_araddr(m_araddr),
      .m_arlen(m_arlen),
      .m_arsize(m_arsize),
      .m_arburst(m_arburst),
      .m_rvalid(m_rvalid),
      .m_rready(m_rready),
      .m_rid(m_rid),
      .m_rdata(m_rdata),
      .m_rresp(m_rresp),
      .m_rlast(m_rlast),
      .msh_mrd_valid(msh_mrd_valid),
      .mem_mrd_ready(mem_mrd_ready),
      .msh_mrd_idx(msh_mrd_idx),
      .msh_mrd_addr(msh_mrd_addr),
      .msh_mrd_demand(msh_mrd_demand),
      .mem_mrsp_valid(mem_mrsp_valid),
      .msh_mrsp_ready(msh_mrsp_ready),
      .mem_mrsp_idx(mem_mrsp_idx),
      .mem_mrsp_data(mem_mrsp_data),
      .mem_mrsp_resp(mem_mrsp_resp),
      .wbb_mwr_valid(wbb_mwr_valid),
      .mem_mwr_ready(mem_mwr_ready),
      .wbb_mwr_addr(wbb_mwr_addr),
      .wbb_mwr_data(wbb_mwr_data),
      .wbb_mwr_strb(wbb_mwr_strb),
      .wbb_mwr_part(wbb_mwr_part),
      .wbb_mwr_urgent(wbb_mwr_urgent),
      .wbb_mwr_charged(wbb_mwr_charged),
      .wbb_mwr_snap(wbb_mwr_snap),
      .wbb_count(wbb_count),
      .mnt_drain(mnt_drain),
      .mnt_snap(mnt_snap),
      .csr_drain_cfg(csr_drain_cfg),
      .mem_wb_done(mem_wb_done),
      .mem_wb_done_part(mem_wb_done_part),
      .mem_snap_busy(mem_snap_busy),
      .mem_err_valid(mem_err_valid),
      .mem_err_code(mem_err_code),
      .mem_err_info(mem_err_info)
  );

  int cycle;
  int errors;

  function automatic void fail(string msg);
    $error("cycle %0d: %s", cycle, msg);
    errors++;
  endfunction

  function automatic logic [LA_W-1:0] line_of(int i);
    return LA_W'(32'h40 + i * 5);
  endfunction

  function automatic logic [DATA_W-1:0] rand_line();
    logic [DATA_W-1:0] d;
    for (int i = 0; i < DATA_W / 32; i++) d[i*32+:32] = $urandom;
    return d;
  endfunction

  // memory model: images, reads with random latency, writes completed out of order
  logic [DATA_W-1:0] mem_image[logic [LA_W-1:0]];
  logic [DATA_W-1:0] exp_image[logic [LA_W-1:0]];

  typedef struct {
    logic [MEM_ID_W-1:0] id;
    logic [DATA_W-1:0] data;
    logic [1:0] resp;
    int due;
  } read_t;
  typedef struct {
    logic [MEM_ID_W-1:0] id;
    logic [LA_W-1:0] line;
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    int due;
  } write_t;

  read_t mem_reads[$];
  write_t mem_writes[$];
  logic [MEM_ID_W-1:0] aw_ids[$];
  logic [LA_W-1:0] aw_lines[$];
  logic [DATA_W-1:0] w_datas[$];
  logic [STRB_W-1:0] w_strbs[$];
  int err_pct;

  function automatic logic [DATA_W-1:0] mem_get(logic [LA_W-1:0] line);
    if (!mem_image.exists(line)) mem_image[line] = {16{line[31:0] ^ 32'h5a5a0000}};
    return mem_image[line];
  endfunction

  // tb view of the write-back buffer and the mshrs
  typedef struct {
    logic [LA_W-1:0] line;
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic [PART_W-1:0] part;
    logic urgent;
    logic charged;
    logic snap;
  } entry_t;
  entry_t wbb_q[$];
  // writes taken into the port's intake, in order, until they move to the tracker
  entry_t intake_q[$];
  int wr_open[logic [LA_W-1:0]];
  int trk_open[logic [LA_W-1:0]];
  logic [PART_W-1:0] id_part[int];
  bit id_charged[int];
  bit id_flagged[int];
  int n_open;
  int n_charged_done;
  int n_snaps;
  int n_flagged_done;
  bit done_due;
  bit snap_busy_exp;
  int charged_pct;
  int snap_pct;
  int snap_rate;
  logic [LA_W-1:0] id_line[int];
  logic [LA_W-1:0] rd_line[int];
  logic [DATA_W-1:0] rd_exp[int];
  int rd_pending_idx[$];
  logic rd_issued[int];
  int n_reads;
  int n_writes;
  int n_done;
  int n_err;
  int n_held;
  int n_drain_writes;
  int n_hyst_writes;
  int n_intake_full;
  bit prev_allowed;
  bit prev_read_waiting;
  bit prev_hyst;
  int exp_done;
  int exp_err;
  logic [LA_W-1:0] exp_err_info[$];
  logic [PART_W-1:0] exp_done_part[$];
  logic drain_model;
  logic rd_taken;
  logic wr_taken;
  logic read_gen_on;
  logic write_gen_on;
  int read_rate;
  int write_rate;
  int urgent_pct;

  // model of the read intake: a two-entry receive buffer that passes through when empty, two
  // slots for reads whose line has a write in the intake or the tracker, and the ar register
  typedef struct {
    int idx;
    logic [LA_W-1:0] line;
    bit demand;
  } rd_item_t;
  rd_item_t rd_buf_q[$];
  rd_item_t held_item[2];
  bit held_used[2];
  rd_item_t ar_item;
  bit ar_used;
  int n_rd_chances;
  int n_rd_taken_port;
  int n_held_reads;
  int n_demand_first;

  function automatic bit pick_is_demand(int pick, rd_item_t head);
    return (pick == -1) ? head.demand : held_item[pick].demand;
  endfunction

  function automatic bit write_open(logic [LA_W-1:0] line);
    return wr_open.exists(line) && wr_open[line] > 0;
  endfunction

  function automatic int mshr_open(logic [LA_W-1:0] line);
    int n;
    n = 0;
    foreach (rd_line[i]) if (rd_line[i] == line) n++;
    return n;
  endfunction

  function automatic int wbb_holds(logic [LA_W-1:0] line);
    int n;
    n = 0;
    foreach (wbb_q[i]) if (wbb_q[i].line == line) n++;
    return n;
  endfunction

  wire [7:0] high_mark = {3'd0, csr_drain_cfg[4:0]};
  wire [7:0] low_mark = {3'd0, csr_drain_cfg[12:8]};

  // checks at each edge, then model updates
  always @(posedge clk) begin
    if (rst_n) begin
      logic hazard;
      int level;
      cycle++;
      if (cycle > WATCHDOG) begin
        $display("TEST FAILED: watchdog");
        $fatal(1, "watchdog");
      end

      // quota returns for charged writes only, and the snapshot stays busy until its last b
      if (mem_wb_done != done_due)
        fail($sformatf("write-back done %b, expected %b", mem_wb_done, done_due));
      if (mem_snap_busy != snap_busy_exp)
        fail($sformatf("snapshot busy %b, expected %b", mem_snap_busy, snap_busy_exp));
      done_due = 0;

      // read intake, judged on the writes taken before this cycle and not yet answered
      begin
        rd_item_t offer;
        rd_item_t head;
        bit head_valid;
        bit head_go;
        bit [1:0] held_go;
        int pick;
        int load;
        bit ar_free;
        bit take;
        offer.idx = int'(msh_mrd_idx);
        offer.line = msh_mrd_addr;
        offer.demand = msh_mrd_demand;
        if (mem_mrd_ready !== (rd_buf_q.size() != 2))
          fail($sformatf("read ready %b with %0d reads buffered", mem_mrd_ready, rd_buf_q.size()));
        if (m_arvalid !== ar_used || (ar_used && int'(m_arid) != ar_item.idx))
          fail($sformatf("ar valid %b id %0d, expected %b id %0d", m_arvalid, m_arid, ar_used, ar_item.idx));
        head_valid = (rd_buf_q.size() != 0) || msh_mrd_valid;
        head = (rd_buf_q.size() != 0) ? rd_buf_q[0] : offer;
        head_go = head_valid && !write_open(head.line);
        for (int i = 0; i < 2; i++) held_go[i] = held_used[i] && !write_open(held_item[i].line);
        ar_free = !ar_used || m_arready;

        // demand first, held reads ahead of the head within a kind
        pick = -2;
        for (int i = 1; i >= 0; i--) if (held_go[i] && held_item[i].demand) pick = i;
        if (pick < 0 && head_go && head.demand) pick = -1;
        if (pick == -2) for (int i = 1; i >= 0; i--) if (held_go[i]) pick = i;
        if (pick == -2 && head_go) pick = -1;
        if (pick != -2 && !pick_is_demand(pick, head) &&
            ((head_go && head.demand) || (held_go[0] && held_item[0].demand) || (held_go[1] && held_item[1].demand)))
          fail("model: prefetch picked over demand");
        if (pick != -2 && pick_is_demand(pick, head) && ar_free) n_demand_first++;

        // a head whose line has a write waiting moves to the lowest free slot
        load = -1;
        if (head_valid && !head_go) begin
          for (int i = 1; i >= 0; i--) if (!held_used[i]) load = i;
          n_held++;
        end
        take = (pick == -1 && ar_free) || (load >= 0);

        if (msh_mrd_valid && rd_buf_q.size() != 2) n_rd_chances++;
        if (msh_mrd_valid && mem_mrd_ready) begin
          rd_exp[msh_mrd_idx] = exp_image.exists(msh_mrd_addr) ? exp_image[msh_mrd_addr] :
              mem_get(msh_mrd_addr);
          rd_issued[msh_mrd_idx] = 1'b1;
          rd_taken = 1'b1;
          n_reads++;
          n_rd_taken_port++;
          rd_buf_q.push_back(offer);
        end
        if (take) void'(rd_buf_q.pop_front());
        if (ar_free) begin
          ar_used = (pick != -2);
          if (pick == -1) ar_item = head;
          else if (pick >= 0) begin
            ar_item = held_item[pick];
            held_used[pick] = 0;
          end
        end
        if (load >= 0) begin
          held_item[load] = head;
          held_used[load] = 1;
          n_held_reads++;
        end
        hazard = head_go || (|held_go);
      end

      // write sent from the intake in order, never two of one line to memory at once
      level = wbb_count + intake_q.size();
      if (intake_q.size() == 2) n_intake_full++;
      if (dut.wr_go) begin
        entry_t head;
        if (intake_q.size() == 0) begin
          fail("write sent with an empty intake");
        end else begin
          head = intake_q.pop_front();
          if (trk_open.exists(head.line) && trk_open[head.line] > 0)
            fail("second write to a line with a write outstanding");
          if (!trk_open.exists(head.line)) trk_open[head.line] = 0;
          trk_open[head.line]++;
          id_charged[dut.trk_free_idx] = head.charged;
          id_flagged[dut.trk_free_idx] = head.snap | mnt_snap;
          id_part[dut.trk_free_idx] = head.part;
        end
      end
      if (mnt_snap) begin
        foreach (id_flagged[id]) id_flagged[id] = 1;
        foreach (intake_q[i]) intake_q[i].snap = 1'b1;
        n_snaps++;
      end

      // write taken into the intake under the policy of the cycle before, with the intake
      // counted beside the buffer
      if (wbb_mwr_valid && mem_mwr_ready) begin
        entry_t e;
        if (!prev_allowed) fail("write taken while a read waited below the watermark");
        if (prev_read_waiting) n_drain_writes++;
        if (prev_hyst) n_hyst_writes++;
        e.line = wbb_mwr_addr;
        e.part = wbb_mwr_part;
        e.urgent = wbb_mwr_urgent;
        e.charged = wbb_mwr_charged;
        e.snap = wbb_mwr_snap | mnt_snap;
        if (intake_q.size() >= 2) fail("write taken into a full intake");
        intake_q.push_back(e);
        if (!wr_open.exists(wbb_mwr_addr)) wr_open[wbb_mwr_addr] = 0;
        wr_open[wbb_mwr_addr]++;
        wr_taken = 1'b1;
        n_writes++;
        n_open++;
      end
      prev_read_waiting = hazard;
      prev_allowed = wbb_mwr_urgent || mnt_drain || drain_model || (level >= high_mark) || !prev_read_waiting;
      prev_hyst = prev_read_waiting && drain_model && !wbb_mwr_urgent && !mnt_drain && level < high_mark;
      if (level >= high_mark) drain_model <= 1'b1;
      else if (level <= low_mark) drain_model <= 1'b0;

      // axi side
      if (m_arvalid && m_arready) begin
        read_t rd;
        logic [LA_W-1:0] line;
        line = m_araddr[PA_W-1:OFF_W];
        if (write_open(line)) fail("read sent behind an outstanding write of its line");
        if (m_araddr[OFF_W-1:0] != 0 || m_arlen != 0 || m_arsize != 3'd6 || m_arburst != 2'b01)
          fail("ar fields");
        if (!rd_line.exists(m_arid) || rd_line[m_arid] != line)
          fail("arid does not name the mshr of this line");
        rd.id   = m_arid;
        rd.data = mem_get(line);
        rd.resp = ($urandom_range(99) < err_pct) ? RESP_SLVERR : RESP_OKAY;
        rd.due  = cycle + $urandom_range(4, 60);
        mem_reads.push_back(rd);
      end
      if (m_awvalid && m_awready) begin
        if (m_awaddr[OFF_W-1:0] != 0 || m_awlen != 0 || m_awsize != 3'd6 || m_awburst != 2'b01)
          fail("aw fields");
        aw_ids.push_back(m_awid);
        aw_lines.push_back(m_awaddr[PA_W-1:OFF_W]);
      end
      if (m_wvalid && m_wready) begin
        if (!m_wlast) fail("wlast");
        w_datas.push_back(m_wdata);
        w_strbs.push_back(m_wstrb);
      end
      if (m_rvalid && m_rready) m_rvalid <= 1'b0;
      if (m_bvalid) begin
        int id;
        id = m_bid;
        exp_done++;
        if (id_charged[id]) begin
          exp_done_part.push_back(id_part[id]);
          done_due = 1;
          n_charged_done++;
        end
        if (id_flagged[id]) n_flagged_done++;
        id_flagged.delete(id);
        id_charged.delete(id);
        n_open--;
        if (m_bresp == RESP_SLVERR) begin
          exp_err++;
          exp_err_info.push_back(id_line[id]);
        end
        wr_open[id_line[id]]--;
        trk_open[id_line[id]]--;
        m_bvalid <= 1'b0;
      end

      // mshr side
      if (mem_mrsp_valid && msh_mrsp_ready) begin
        int idx;
        idx = mem_mrsp_idx;
        if (!rd_issued.exists(idx)) fail($sformatf("response for idle mshr %0d", idx));
        else if (mem_mrsp_resp == RESP_OKAY && mem_mrsp_data != rd_exp[idx])
          fail($sformatf("read data mshr %0d", idx));
        rd_issued.delete(idx);
        rd_line.delete(idx);
      end
      if (mem_wb_done) begin
        n_done++;
        if (exp_done_part.size() == 0) fail("done without a write response");
        else if (mem_wb_done_part != exp_done_part.pop_front()) fail("done partition");
      end
      snap_busy_exp = 0;
      foreach (id_flagged[id]) if (id_flagged[id]) snap_busy_exp = 1;
      foreach (intake_q[i]) if (intake_q[i].snap) snap_busy_exp = 1;
      if (mem_err_valid) begin
        n_err++;
        if (mem_err_code != ERR_MEM_WRITE) fail("error code");
        if (exp_err_info.size() == 0) fail("error without a failed write");
        else if (mem_err_info != exp_err_info.pop_front()) fail("error address");
      end
    end
  end

  // memory responses and ready signals, driven after the edge
  always @(negedge clk) begin
    if (rst_n) begin
      m_arready <= ($urandom_range(3) != 0);
      m_awready <= ($urandom_range(2) != 0);
      m_wready <= ($urandom_range(2) != 0);
      msh_mrsp_ready <= ($urandom_range(4) != 0);

      // pair address and data into writes
      while (aw_ids.size() > 0 && w_datas.size() > 0) begin
        write_t wr;
        wr.id = aw_ids.pop_front();
        wr.line = aw_lines.pop_front();
        wr.data = w_datas.pop_front();
        wr.strb = w_strbs.pop_front();
        wr.due = cycle + $urandom_range(3, 50);
        id_line[wr.id] = wr.line;
        mem_writes.push_back(wr);
      end

      // any due read, in any order
      if (!m_rvalid && mem_reads.size() > 0) begin
        int pick;
        pick = $urandom_range(mem_reads.size() - 1);
        if (mem_reads[pick].due <= cycle) begin
          m_rvalid <= 1'b1;
          m_rid <= mem_reads[pick].id;
          m_rdata <= mem_reads[pick].data;
          m_rresp <= mem_reads[pick].resp;
          mem_reads.delete(pick);
        end
      end

      // any due write: applied to memory as its response goes out
      if (!m_bvalid && mem_writes.size() > 0) begin
        int pick;
        pick = $urandom_range(mem_writes.size() - 1);
        if (mem_writes[pick].due <= cycle) begin
          logic [DATA_W-1:0] d;
          d = mem_get(mem_writes[pick].line);
          for (int i = 0; i < STRB_W; i++)
          if (mem_writes[pick].strb[i]) d[i*8+:8] = mem_writes[pick].data[i*8+:8];
          mem_image[mem_writes[pick].line] = d;
          m_bvalid <= 1'b1;
          m_bid <= mem_writes[pick].id;
          m_bresp <= ($urandom_range(99) < err_pct) ? RESP_SLVERR : RESP_OKAY;
          mem_writes.delete(pick);
        end
      end
    end
  end

  // mshr read source: offers any pending read, may switch while one is held
  always @(negedge clk) begin
    if (rst_n) begin
      if (rd_taken) begin
        rd_taken = 1'b0;
        foreach (rd_pending_idx[i])
        if (rd_pending_idx[i] == msh_mrd_idx) begin
          rd_pending_idx.delete(i);
          break;
        end
        msh_mrd_valid <= 1'b0;
      end
      if (read_gen_on && $urandom_range(99) < read_rate && rd_line.size() < MSHRS) begin
        int idx;
        logic [LA_W-1:0] line;
        do idx = $urandom_range(MSHRS - 1); while (rd_line.exists(idx));
        line = line_of($urandom_range(LINES - 1));
        if (wbb_holds(line) == 0) begin
          rd_line[idx] = line;
          rd_pending_idx.push_back(idx);
        end
      end
      if (rd_pending_idx.size() > 0 && (!msh_mrd_valid || $urandom_range(3) == 0)) begin
        int pick;
        pick = rd_pending_idx[$urandom_range(rd_pending_idx.size()-1)];
        msh_mrd_valid <= 1'b1;
        msh_mrd_idx <= MSHR_W'(pick);
        msh_mrd_addr <= rd_line[pick];
        msh_mrd_demand <= $urandom_range(1);
      end else if (rd_pending_idx.size() == 0) begin
        msh_mrd_valid <= 1'b0;
      end
    end
  end

  // write-back buffer source: urgent entries first, else the oldest
  always @(negedge clk) begin
    if (rst_n) begin
      int pick;
      if (wr_taken) begin
        wr_taken = 1'b0;
        foreach (wbb_q[i])
        if (wbb_q[i].line == wbb_mwr_addr && wbb_q[i].data == wbb_mwr_data) begin
          wbb_q.delete(i);
          break;
        end
      end
      if (write_gen_on && $urandom_range(99) < write_rate && wbb_q.size() < WBBS) begin
        entry_t e;
        logic [DATA_W-1:0] d;
        e.line = line_of($urandom_range(LINES - 1));
        if (mshr_open(e.line) == 0) begin
          e.data = rand_line();
          e.strb = ($urandom_range(3) == 0) ? STRB_W'({$urandom, $urandom}) : {STRB_W{1'b1}};
          e.part = PART_W'($urandom);
          e.urgent = ($urandom_range(99) < urgent_pct);
          e.charged = ($urandom_range(99) < charged_pct);
          e.snap = ($urandom_range(99) < snap_pct);
          d = exp_image.exists(e.line) ? exp_image[e.line] : mem_get(e.line);
          for (int i = 0; i < STRB_W; i++) if (e.strb[i]) d[i*8+:8] = e.data[i*8+:8];
          exp_image[e.line] = d;
          wbb_q.push_back(e);
        end
      end
      pick = -1;
      // an urgent entry never passes an older entry of its own line
      foreach (wbb_q[i]) begin
        if (pick < 0 && (wbb_q[i].urgent || mnt_drain)) begin
          logic older;
          older = 1'b0;
          for (int j = 0; j < i; j++) if (wbb_q[j].line == wbb_q[i].line) older = 1'b1;
          if (!older) pick = i;
        end
      end
      if (pick < 0 && wbb_q.size() > 0) pick = 0;
      wbb_count <= WBB_CNT_W'(wbb_q.size());
      mnt_snap  <= (snap_rate != 0) && ($urandom_range(snap_rate - 1) == 0);
      if (pick >= 0) begin
        wbb_mwr_valid <= 1'b1;
        wbb_mwr_addr <= wbb_q[pick].line;
        wbb_mwr_data <= wbb_q[pick].data;
        wbb_mwr_strb <= wbb_q[pick].strb;
        wbb_mwr_part <= wbb_q[pick].part;
        wbb_mwr_urgent <= wbb_q[pick].urgent;
        wbb_mwr_charged <= wbb_q[pick].charged;
        wbb_mwr_snap <= wbb_q[pick].snap;
      end else begin
        wbb_mwr_valid <= 1'b0;
      end
    end
  end

  task automatic settle();
    int quiet;
    quiet = 0;
    while (quiet < 30) begin
      @(negedge clk);
      quiet = (rd_line.size() == 0 && wbb_q.size() == 0 && n_open == 0 && mem_writes.size() == 0) ? quiet + 1 : 0;
    end
  endtask

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    msh_mrd_valid = 1'b0;
    msh_mrd_idx = '0;
    msh_mrd_addr = '0;
    msh_mrd_demand = 1'b0;
    wbb_mwr_valid = 1'b0;
    wbb_mwr_addr = '0;
    wbb_mwr_data = '0;
    wbb_mwr_strb = '0;
    wbb_mwr_part = '0;
    wbb_mwr_urgent = 1'b0;
    wbb_mwr_charged = 1'b0;
    wbb_mwr_snap = 1'b0;
    wbb_count = '0;
    mnt_drain = 1'b0;
    mnt_snap = 1'b0;
    charged_pct = 80;
    snap_pct = 10;
    snap_rate = 200;
    n_open = 0;
    ar_used = 0;
    held_used[0] = 0;
    held_used[1] = 0;
    n_rd_chances = 0;
    n_rd_taken_port = 0;
    n_held_reads = 0;
    n_demand_first = 0;
    done_due = 0;
    snap_busy_exp = 0;
    csr_drain_cfg = (4 << 8) | 12;
    m_arready = 1'b0;
    m_awready = 1'b0;
    m_wready = 1'b0;
    m_rvalid = 1'b0;
    m_rid = '0;
    m_rdata = '0;
    m_rresp = '0;
    m_rlast = 1'b1;
    m_bvalid = 1'b0;
    m_bid = '0;
    m_bresp = '0;
    msh_mrsp_ready = 1'b0;
    drain_model = 1'b0;
    rd_taken = 1'b0;
    wr_taken = 1'b0;
    err_pct = 0;
    urgent_pct = 0;
    read_rate = 50;
    write_rate = 40;
    read_gen_on = 1'b0;
    write_gen_on = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // mixed traffic on few lines, default watermarks
    read_gen_on = 1'b1;
    write_gen_on = 1'b1;
    repeat (8000) @(negedge clk);
    read_gen_on  = 1'b0;
    write_gen_on = 1'b0;
    settle();

    // reads always waiting: writes go only at the watermark, with errors on b and r
    err_pct = 5;
    read_rate = 95;
    write_rate = 30;
    csr_drain_cfg = (LOW_TEST << 8) | HIGH_TEST;
    read_gen_on = 1'b1;
    write_gen_on = 1'b1;
    repeat (8000) @(negedge clk);

    // fill to the high watermark, then stop writing: the buffer drains toward the low one
    repeat (4) begin
      write_rate = 100;
      for (int i = 0; i < 500 && wbb_count < HIGH_TEST; i++) @(negedge clk);
      write_rate = 0;
      repeat (300) @(negedge clk);
    end
    write_rate   = 30;
    read_gen_on  = 1'b0;
    write_gen_on = 1'b0;
    settle();

    // urgent entries and maintenance drain
    urgent_pct   = 20;
    read_gen_on  = 1'b1;
    write_gen_on = 1'b1;
    repeat (4000) @(negedge clk);
    mnt_drain = 1'b1;
    repeat (2000) @(negedge clk);
    mnt_drain = 1'b0;
    read_gen_on = 1'b0;
    write_gen_on = 1'b0;
    settle();

    // one snapshot under steady writes ends with its own b responses, not when the tracker empties
    snap_rate = 0;
    snap_pct = 0;
    urgent_pct = 0;
    write_rate = 90;
    write_gen_on = 1'b1;
    repeat (300) @(negedge clk);
    begin
      int t0;
      int open_at_end;
      if (n_open == 0) fail("directed snapshot: no write outstanding");
      mnt_snap = 1'b1;
      @(negedge clk);
      mnt_snap = 1'b0;
      t0 = cycle;
      open_at_end = -1;
      while (cycle - t0 < 400 && open_at_end < 0) begin
        @(negedge clk);
        if (!mem_snap_busy) open_at_end = n_open;
      end
      if (open_at_end < 0) fail("directed snapshot: still busy after 400 cycles");
      else if (open_at_end == 0)
        fail("directed snapshot: the tracker emptied, so the step shows nothing");
    end
    write_gen_on = 1'b0;
    settle();

    foreach (exp_image[line])
    if (mem_get(line) != exp_image[line]) fail($sformatf("memory line %h", line));
    if (n_done != n_charged_done || exp_done != n_writes || n_charged_done == n_writes || n_charged_done == 0)
      fail("write completions do not match");
    if (n_snaps < 20 || n_flagged_done < 50) fail("too few snapshots or flagged writes");
    if (n_err != exp_err || exp_err == 0) fail("write errors do not match");
    if (n_held == 0 || n_held_reads == 0) fail("no read was ever held behind a write");
    if (n_rd_taken_port != n_rd_chances)
      fail($sformatf("%0d reads taken in %0d cycles that could take one", n_rd_taken_port, n_rd_chances));
    if (rd_buf_q.size() != 0 || held_used[0] || held_used[1] || ar_used) fail("reads left in the intake");
    if (n_drain_writes == 0) fail("no write drained while reads waited");
    // with two entries there is no level between the watermarks
    if (n_hyst_writes == 0 && HIGH_TEST - LOW_TEST > 1)
      fail("no write drained below the high watermark toward the low one");
    if (n_intake_full == 0) fail("the intake never held two writes");
    if (n_open != 0 || dut.trk_valid_q != '0 || intake_q.size() != 0 || mem_snap_busy) fail("not idle at the end");
    $display("reads: %0d taken in %0d cycles that could take one, %0d held behind a write, %0d sent demand",
             n_rd_taken_port, n_rd_chances, n_held_reads, n_demand_first);
    $display("reads %0d writes %0d held-cycles %0d drain-writes %0d below-high %0d errors %0d",
             n_reads, n_writes, n_held, n_drain_writes, n_hyst_writes, n_err);
    $display("charged completions %0d, snapshots %0d, flagged writes completed %0d, cycles with a full intake %0d",
             n_charged_done, n_snaps, n_flagged_done, n_intake_full);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end
endmodule
