class fl_axi_master;
  virtual fl_axi_if vif;
  fl_env env;
  int slice;

  fl_burst ar_q[$];
  fl_burst aw_q[$];
  fl_burst w_q[$];
  fl_burst rd_pend[$];
  fl_burst wr_pend[$];
  fl_burst ar_cur;
  fl_burst aw_cur;
  fl_burst w_cur;
  fl_burst r_mid;
  int w_beat;
  bit w_active;

  int rd_out;
  int wr_out;
  int max_rd = 64;
  int max_wr = 32;
  int rready_pct = 100;
  int bready_pct = 100;
  int addr_gap_pct = 0;
  int w_gap_pct = 0;

  // statistics
  longint r_lines;
  longint r_beats;
  longint bursts_done;
  longint reads_behind_fill;
  longint writes_behind_fill;
  fl_burst finished[$];
  bit keep_finished;

  // burst tags are unique over every slice's master
  static int next_tag;

  function new(fl_env env, int slice, virtual fl_axi_if vif);
    this.env = env;
    this.slice = slice;
    this.vif = vif;
  endfunction

  function void abandon();
    foreach (rd_pend[i]) rd_pend[i].aborted = 1;
    foreach (wr_pend[i]) wr_pend[i].aborted = 1;
    foreach (ar_q[i]) ar_q[i].aborted = 1;
    foreach (aw_q[i]) aw_q[i].aborted = 1;
    if (ar_cur != null) ar_cur.aborted = 1;
    if (aw_cur != null) aw_cur.aborted = 1;
    ar_q.delete();
    aw_q.delete();
    w_q.delete();
    rd_pend.delete();
    wr_pend.delete();
    ar_cur = null;
    aw_cur = null;
    w_cur = null;
    r_mid = null;
    w_active = 0;
    rd_out = 0;
    wr_out = 0;
  endfunction

  function void push(fl_burst b);
    b.t_queued = cycle;
    if (b.write) aw_q.push_back(b);
    else ar_q.push_back(b);
  endfunction

  // A read that overtakes the queued reads of other partitions goes out on the next free AR cycle. The AR
  // already presented is not withdrawn, because ARVALID must stay high until its handshake.
  function void push_ahead(fl_burst b);
    int i = 0;
    b.t_queued = cycle;
    while (i < ar_q.size() && env.cfg.part_of(ar_q[i].user) == env.cfg.part_of(b.user)) i++;
    ar_q.insert(i, b);
  endfunction

  function bit idle();
    return ar_q.size() == 0 && aw_q.size() == 0 && w_q.size() == 0 && rd_pend.size() == 0 &&
        wr_pend.size() == 0 && ar_cur == null && aw_cur == null && w_cur == null;
  endfunction

  function int outstanding();
    return rd_pend.size() + wr_pend.size() + ar_q.size() + aw_q.size() + (ar_cur != null) + (aw_cur != null);
  endfunction

  task run();
    vif.arvalid <= 1'b0;
    vif.awvalid <= 1'b0;
    vif.wvalid <= 1'b0;
    vif.rready <= 1'b0;
    vif.bready <= 1'b0;
    vif.arid <= '0;
    vif.araddr <= '0;
    vif.arlen <= '0;
    vif.arsize <= '0;
    vif.arburst <= '0;
    vif.arlock <= '0;
    vif.aruser <= '0;
    vif.awid <= '0;
    vif.awaddr <= '0;
    vif.awlen <= '0;
    vif.awsize <= '0;
    vif.awburst <= '0;
    vif.awlock <= '0;
    vif.awuser <= '0;
    vif.wdata <= '0;
    vif.wstrb <= '0;
    vif.wlast <= '0;
    fork
      ar_loop();
      aw_loop();
      w_loop();
      r_loop();
      b_loop();
    join_none
  endtask

  // address read
  task ar_loop();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        vif.arvalid <= 1'b0;
        continue;
      end
      if (ar_cur != null && vif.arready === 1'b1) begin
        accept_ar(ar_cur);
        ar_cur = null;
        vif.arvalid <= 1'b0;
      end
      if (ar_cur == null && ar_q.size() > 0 && rd_out < max_rd && $urandom_range(99) >= addr_gap_pct) begin
        ar_cur = ar_q.pop_front();
        rd_out++;
        vif.arid <= ar_cur.id;
        vif.araddr <= ar_cur.addr;
        vif.arlen <= 8'(ar_cur.len);
        vif.arsize <= 3'(ar_cur.size);
        vif.arburst <= 2'(ar_cur.burst);
        vif.arlock <= ar_cur.lock;
        vif.aruser <= ar_cur.user;
        vif.arvalid <= 1'b1;
      end
    end
  endtask

  function void accept_ar(fl_burst b);
    b.t_addr = cycle;
    if (env.trace) env.note($sformatf("AR %s", b.describe()));
    b.tag = next_tag++;
    rd_pend.push_back(b);
    if (b.cached()) foreach (b.req_la[r]) if (env.mem[slice].reading(b.req_la[r])) reads_behind_fill++;
    if (b.cached() && b.to_model)
      for (int r = 0; r < b.nreq(); r++) env.model.read_issued(slice, b.req_la[r], env.cfg.part_of(b.user), b.tag, r);
  endfunction

  // read data
  task r_loop();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        vif.rready <= 1'b0;
        continue;
      end
      if (vif.rvalid === 1'b1 && vif.rready === 1'b1) r_beat(vif.rid, vif.rdata, vif.rresp, vif.rlast);
      vif.rready <= ($urandom_range(99) < rready_pct);
    end
  endtask

  function void r_beat(bit [11:0] rid, line_t data, bit [1:0] resp, bit last);
    fl_burst b;
    int idx = -1;
    int beat;
    foreach (rd_pend[i])
      if (rd_pend[i].id == rid) begin
        idx = i;
        break;
      end
    if (idx < 0) begin
      env.error($sformatf("slice %0d: R beat with RID 0x%0h and no read outstanding", slice, rid));
      return;
    end
    b = rd_pend[idx];
    if (r_mid != null && r_mid != b)
      env.error($sformatf("slice %0d: R beat of RID 0x%0h inside a line request of RID 0x%0h", slice, rid, r_mid.id));
    beat = b.beats_done;
    if (beat == 0) b.t_first = cycle;
    b.rdata[beat] = data;
    b.rresp[beat] = resp;
    r_beats++;
    if (last !== (beat == b.len))
      env.error($sformatf("slice %0d: RLAST %0b on beat %0d of %s", slice, last, beat, b.describe()));
    b.beats_done++;
    if (!b.cached()) begin
      if (b.misrouted && beat == 0) env.model.misroute(cycle);
      if (resp != b.bypass_resp())
        env.error($sformatf("slice %0d: beat %0d resp %0d, expected %0d, %s%s", slice, beat, resp,
                            b.bypass_resp(), b.misrouted ? "misrouted " : "", b.describe()));
    end else begin
      int r = 0;
      while (b.req_last[r] < beat) r++;
      r_mid = (beat == b.req_last[r]) ? null : b;
      if (beat == b.req_last[r]) finish_read_req(b, r);
    end
    if (beat == b.len) begin
      b.done = 1;
      b.t_done = cycle;
      rd_pend.delete(idx);
      rd_out--;
      bursts_done++;
      if (keep_finished) finished.push_back(b);
    end
  endfunction

  function void finish_read_req(fl_burst b, int r);
    bit [1:0] resp = b.rresp[b.req_first[r]];
    line_t data = b.rdata[b.req_first[r]];
    string msg;
    r_lines++;
    b.t_req_done[r] = cycle;
    for (int k = b.req_first[r] + 1; k <= b.req_last[r]; k++) begin
      if (b.rresp[k] != resp)
        env.error($sformatf("slice %0d: responses %0d and %0d within one line request, beat %0d of %s", slice,
                            resp, b.rresp[k], k, b.describe()));
      if (resp == OKAY && b.rdata[k] != data)
        env.error($sformatf("slice %0d: beat %0d of a line request carries another line image, %s", slice, k,
                            b.describe()));
    end
    if (resp == EXOKAY) env.error($sformatf("slice %0d: EXOKAY on R, %s", slice, b.describe()));
    if (b.expect_resp >= 0 && resp != 2'(b.expect_resp))
      env.error($sformatf("slice %0d: line 0x%0h resp %0d, test expects %0d, %s", slice, b.req_la[r] << 6, resp,
                          b.expect_resp, b.describe()));
    if (b.to_model && !env.model.check_read(slice, b.req_la[r], b.tag, r, data, resp, msg))
      env.error($sformatf("slice %0d: read line 0x%0h of %s: %s", slice, b.req_la[r] << 6, b.describe(), msg));
  endfunction

  // address write
  task aw_loop();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        vif.awvalid <= 1'b0;
        continue;
      end
      if (aw_cur != null && vif.awready === 1'b1) begin
        accept_aw(aw_cur);
        aw_cur = null;
        vif.awvalid <= 1'b0;
      end
      if (aw_cur == null && aw_q.size() > 0 && wr_out < max_wr && $urandom_range(99) >= addr_gap_pct) begin
        aw_cur = aw_q.pop_front();
        wr_out++;
        w_q.push_back(aw_cur);
        vif.awid <= aw_cur.id;
        vif.awaddr <= aw_cur.addr;
        vif.awlen <= 8'(aw_cur.len);
        vif.awsize <= 3'(aw_cur.size);
        vif.awburst <= 2'(aw_cur.burst);
        vif.awlock <= aw_cur.lock;
        vif.awuser <= aw_cur.user;
        vif.awvalid <= 1'b1;
      end
    end
  endtask

  function void accept_aw(fl_burst b);
    b.t_addr = cycle;
    if (env.trace) begin
      env.note($sformatf("AW %s", b.describe()));
      for (int r = 0; r < b.nreq(); r++)
        env.note($sformatf("   line 0x%0h strb %016h data %0h", b.req_la[r] << 6, b.req_wstrb[r], b.req_wdata[r]));
    end
    b.tag = next_tag++;
    wr_pend.push_back(b);
    if (b.cached()) foreach (b.req_la[r]) if (env.mem[slice].reading(b.req_la[r])) writes_behind_fill++;
    if (b.cached() && b.to_model)
      for (int r = 0; r < b.nreq(); r++)
        env.model.write_issued(slice, b.req_la[r], b.req_wdata[r], b.req_wstrb[r], env.cfg.part_of(b.user), b.tag,
                               r);
  endfunction

  // write data, in AW order
  task w_loop();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        vif.wvalid <= 1'b0;
        w_active = 0;
        continue;
      end
      if (w_active && vif.wready === 1'b1) begin
        w_active = 0;
        vif.wvalid <= 1'b0;
        if (w_beat == w_cur.len) begin
          w_cur.w_done = 1;
          w_cur.t_wlast = cycle;
          w_cur = null;
        end else begin
          w_beat++;
        end
      end
      if (w_cur == null && w_q.size() > 0) begin
        w_cur = w_q.pop_front();
        w_beat = 0;
      end
      if (w_cur != null && !w_active && $urandom_range(99) >= w_gap_pct) begin
        vif.wdata <= w_cur.wdata[w_beat];
        vif.wstrb <= w_cur.wstrb[w_beat];
        vif.wlast <= (w_beat == w_cur.len);
        vif.wvalid <= 1'b1;
        w_active = 1;
      end
    end
  endtask

  // write response
  task b_loop();
    forever begin
      @(posedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        vif.bready <= 1'b0;
        continue;
      end
      if (vif.bvalid === 1'b1 && vif.bready === 1'b1) b_resp(vif.bid, vif.bresp);
      vif.bready <= ($urandom_range(99) < bready_pct);
    end
  endtask

  function void b_resp(bit [11:0] bid, bit [1:0] resp);
    fl_burst b;
    int idx = -1;
    string msg;
    foreach (wr_pend[i])
      if (wr_pend[i].id == bid) begin
        idx = i;
        break;
      end
    if (idx < 0) begin
      env.error($sformatf("slice %0d: B with BID 0x%0h and no write outstanding", slice, bid));
      return;
    end
    b = wr_pend[idx];
    if (!b.w_done || b.t_wlast >= cycle)
      env.error($sformatf("slice %0d: B before the last W beat of %s", slice, b.describe()));
    b.bresp = resp;
    if (resp == EXOKAY) env.error($sformatf("slice %0d: EXOKAY on B, %s", slice, b.describe()));
    if (!b.cached()) begin
      if (b.misrouted) env.model.misroute(cycle);
      if (resp != b.bypass_resp())
        env.error($sformatf("slice %0d: B resp %0d, expected %0d, %s", slice, resp, b.bypass_resp(), b.describe()));
    end else begin
      if (b.expect_resp >= 0 && resp != 2'(b.expect_resp))
        env.error($sformatf("slice %0d: B resp %0d, test expects %0d, %s", slice, resp, b.expect_resp,
                            b.describe()));
      if (b.to_model && !env.model.check_bresp(slice, b.tag, b.req_la, resp, msg))
        env.error($sformatf("slice %0d: B of %s: %s", slice, b.describe(), msg));
    end
    b.done = 1;
    b.t_done = cycle;
    wr_pend.delete(idx);
    wr_out--;
    bursts_done++;
    if (keep_finished) finished.push_back(b);
  endfunction
endclass
