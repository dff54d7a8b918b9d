class fl_burst;
  bit        write;
  int        slice;
  bit [11:0] id;
  addr_t     addr;
  int        len;
  int        size;
  int        burst;
  bit        lock;
  bit [3:0]  user;
  line_t     wdata[];
  strb_t     wstrb[];

  // beats and line requests
  addr_t     beat_addr[];
  int        req_first[$];
  int        req_last[$];
  addr_t     req_la[$];
  line_t     req_wdata[$];
  strb_t     req_wstrb[$];

  // answered without touching the cache
  bit        misrouted;
  bit        unsupported;
  bit [1:0]  unsupported_resp;

  // results
  int        beats_done;
  line_t     rdata[];
  bit [1:0]  rresp[];
  bit [1:0]  bresp;
  bit        w_done;
  longint    t_wlast;
  bit        done;
  bit        aborted;
  longint    t_queued;
  longint    t_addr;
  longint    t_first;
  longint    t_done;
  // last R beat of each read line request
  longint    t_req_done[int];

  // a test may require a response on every beat or on B
  int        expect_resp = -1;
  // a test may skip the model for lines it checks itself
  bit        to_model = 1;
  // identity of the burst in the model, given at the address handshake
  int        tag = -1;

  function new(bit write, addr_t addr, int len = 0, int size = 6, int burst = INCR, bit [11:0] id = 0,
               bit [3:0] user = 0);
    this.write = write;
    this.addr = addr;
    this.len = len;
    this.size = size;
    this.burst = burst;
    this.id = id;
    this.user = user;
    this.slice = -1;
    if (write) begin
      wdata = new[len + 1];
      wstrb = new[len + 1];
      foreach (wdata[b]) begin
        for (int w = 0; w < 16; w++) wdata[b][w*32+:32] = $urandom;
        wstrb[b] = '1;
      end
    end
  endfunction

  function int nbytes();
    return 1 << size;
  endfunction

  // bytes of the bus used by beat b
  function strb_t lanes(int b);
    strb_t m = '0;
    int lo;
    int hi;
    addr_t a = beat_addr[b];
    lo = int'(a % 64);
    hi = int'((a & ~addr_t'(nbytes() - 1)) % 64) + nbytes() - 1;
    for (int i = lo; i <= hi && i < 64; i++) m[i] = 1'b1;
    return m;
  endfunction

  // strobes that cover exactly the active lanes of every beat
  function void full_strobes();
    foreach (wstrb[b]) wstrb[b] = lanes(b);
  endfunction

  function void compute();
    int     nb;
    int     total;
    addr_t  aligned;
    addr_t  lower;
    addr_t  last_byte;
    unsupported = 0;
    unsupported_resp = OKAY;
    req_first.delete();
    req_last.delete();
    req_la.delete();
    req_wdata.delete();
    req_wstrb.delete();
    beat_addr = new[len + 1];
    rdata = new[len + 1];
    rresp = new[len + 1];
    if (size > 6 || burst == 3 || burst == FIXED) begin
      unsupported = 1;
      unsupported_resp = SLVERR;
      foreach (beat_addr[b]) beat_addr[b] = addr;
      return;
    end
    nb = nbytes();
    aligned = addr & ~addr_t'(nb - 1);
    total = nb * (len + 1);
    if (burst == WRAP) begin
      if (!(len == 1 || len == 3 || len == 7 || len == 15) || aligned != addr) begin
        unsupported = 1;
        unsupported_resp = SLVERR;
        foreach (beat_addr[b]) beat_addr[b] = addr;
        return;
      end
      lower = addr & ~addr_t'(total - 1);
      for (int b = 0; b <= len; b++) beat_addr[b] = lower + ((addr - lower + addr_t'(b * nb)) % addr_t'(total));
    end else begin
      last_byte = aligned + addr_t'(total) - 1;
      if ((last_byte >> 12) != (addr >> 12)) begin
        unsupported = 1;
        unsupported_resp = SLVERR;
        foreach (beat_addr[b]) beat_addr[b] = addr;
        return;
      end
      beat_addr[0] = addr;
      for (int b = 1; b <= len; b++) beat_addr[b] = aligned + addr_t'(b * nb);
    end

    // line requests: unbroken runs of beats in one line
    for (int b = 0; b <= len; b++) begin
      if (b == 0 || (beat_addr[b] >> 6) != (beat_addr[b-1] >> 6)) begin
        req_first.push_back(b);
        req_last.push_back(b);
        req_la.push_back(beat_addr[b] >> 6);
        req_wdata.push_back('0);
        req_wstrb.push_back('0);
      end else begin
        req_last[req_last.size()-1] = b;
      end
      if (write) begin
        strb_t m = wstrb[b] & lanes(b);
        int r = req_la.size() - 1;
        for (int i = 0; i < 64; i++)
          if (m[i]) begin
            req_wdata[r][i*8+:8] = wdata[b][i*8+:8];
            req_wstrb[r][i] = 1'b1;
          end
      end
    end
  endfunction

  // neither misrouted nor unsupported: the burst reaches the cache
  function bit cached();
    return !misrouted && !unsupported;
  endfunction

  function bit [1:0] bypass_resp();
    return misrouted ? DECERR : unsupported_resp;
  endfunction

  function int nreq();
    return req_la.size();
  endfunction

  function string describe();
    return $sformatf("%s slice %0d id 0x%0h addr 0x%0h len %0d size %0d burst %0d user %0d",
                     write ? "write" : "read", slice, id, addr, len, size, burst, user);
  endfunction
endclass
