// ============================================================================
// tb_axi_mem.sv : AXI4 write-only memory with stalls and error regions
// ============================================================================

module tb_axi_mem #(
    parameter int unsigned AddrWidth = 40,
    parameter int unsigned MaxOutstanding = 4,
    parameter int unsigned Rings = 4
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic [          3:0] awid_i,
    input  logic [AddrWidth-1:0] awaddr_i,
    input  logic [          7:0] awlen_i,
    input  logic [          2:0] awsize_i,
    input  logic [          1:0] awburst_i,
    input  logic [          3:0] awcache_i,
    input  logic [          2:0] awprot_i,
    input  logic                 awvalid_i,
    output logic                 awready_o,
    input  logic [        127:0] wdata_i,
    input  logic [         15:0] wstrb_i,
    input  logic                 wlast_i,
    input  logic                 wvalid_i,
    output logic                 wready_o,
    output logic [          3:0] bid_o,
    output logic [          1:0] bresp_o,
    output logic                 bvalid_o,
    input  logic                 bready_i
);

  typedef struct {
    longint unsigned addr;
    int unsigned     len;
    int              ring;
  } burst_t;

  typedef struct {
    logic [127:0] data;
    bit           last;
  } beat_t;

  typedef struct {
    logic [1:0]      resp;
    longint unsigned due;
    longint unsigned addr;
    int unsigned     len;
    int              ring;
  } resp_t;

  logic [127:0] mem[longint unsigned];
  burst_t aw_queue[$];
  beat_t w_queue[$];
  resp_t b_queue[$];

  // stall percentages, set by plusargs
  int unsigned aw_stall = 30;
  int unsigned w_stall = 30;
  int unsigned b_delay_max = 12;

  // error regions
  longint unsigned error_base[4];
  longint unsigned error_size[4];
  logic [1:0] error_resp[4];

  // stall percentages and response delay of each ring, from the host script
  bit ring_stall_set[Rings];
  int unsigned ring_aw_stall[Rings];
  int unsigned ring_w_stall[Rings];
  int unsigned ring_b_delay[Rings];

  // WREADY held low by the host script
  bit w_hold;

  // Write-first orders, both legal for a subordinate. With aw_wait_w AWREADY
  // is raised only while WVALID is high, or once a beat of the waiting
  // address has been taken, because a manager that sent a whole burst ahead
  // of its address has no more data to offer. With w_wait_aw a data beat is
  // taken only once the address of its burst has been accepted.
  bit aw_wait_w = 0;
  bit w_wait_aw = 0;

  // Cycles a manager may wait on a ready that this order holds low before it
  // raises the other valid
  localparam int unsigned ValidWaitLimit = 1000;
  int unsigned aw_alone_cycles = 0;
  int unsigned w_alone_cycles = 0;

  // ring geometry and the unread window of every context, kept by the scoreboard
  longint unsigned ring_base[Rings];
  int unsigned ring_size[Rings];
  int unsigned unread_first[Rings];
  int unsigned unread_count[Rings];

  // Bursts of a halted ring wait for its resume. Every ring waits while the
  // responses of a failed report are collected.
  bit halted[Rings];
  bit collecting;
  // A context reset lets no new burst of its ring through, apart from one
  // address already offered.
  bit ring_closed[Rings];
  bit close_grace[Rings];

  // The testbench closes a ring just after the edge that ends the access
  // phase, in the same time step as this model takes the handshakes of that
  // edge, so the edge of each is kept to judge them in either order.
  realtime last_edge = 0;
  realtime close_edge[Rings];
  always @(posedge clk_i) last_edge = $realtime;

  // The burst in progress at an error response must still complete: its
  // address may be waiting, or its data may have started ahead of it.
  bit aw_grace;
  bit trace = 0;
  int unsigned outstanding;
  longint unsigned cycle;
  longint unsigned bursts;
  longint unsigned error_bursts;

  // time of the last address handshake at the first record of a burst, and
  // of the last address handshake and response of every ring
  realtime aw_time[longint unsigned];
  realtime last_aw_time[Rings];
  realtime last_resp_time[Rings];

  initial begin
    void'($value$plusargs("aw_stall=%d", aw_stall));
    trace = $test$plusargs("trace_axi");
    void'($value$plusargs("w_stall=%d", w_stall));
    void'($value$plusargs("b_delay=%d", b_delay_max));
    aw_wait_w = $test$plusargs("aw_wait_w");
    w_wait_aw = $test$plusargs("w_wait_aw");
    foreach (error_size[i]) begin
      error_base[i] = 0;
      error_size[i] = 0;
      error_resp[i] = 2'b00;
    end
    foreach (ring_base[r]) begin
      ring_base[r] = 0;
      ring_size[r] = 0;
      unread_first[r] = 0;
      unread_count[r] = 0;
      halted[r] = 0;
      ring_closed[r] = 0;
      close_grace[r] = 0;
      close_edge[r] = 0;
      last_aw_time[r] = 0;
      last_resp_time[r] = 0;
      ring_stall_set[r] = 0;
    end
    collecting = 0;
    w_hold = 0;
    aw_grace = 0;
    bursts = 0;
    error_bursts = 0;
  end

  function automatic logic [127:0] peek(longint unsigned addr);
    if (mem.exists(addr >> 4)) return mem[addr>>4];
    return '0;
  endfunction

  // Time of the last address handshake of a burst starting at addr, or -1
  function automatic realtime start_time(longint unsigned addr);
    if (aw_time.exists(addr >> 4)) return aw_time[addr>>4];
    return -1.0;
  endfunction

  function automatic logic [1:0] region_resp(longint unsigned addr);
    for (int i = 0; i < 4; i++) begin
      if (error_size[i] != 0 && addr >= error_base[i] && addr < error_base[i] + error_size[i])
        return error_resp[i];
    end
    return 2'b00;
  endfunction

  function automatic int ring_of(longint unsigned addr);
    for (int r = 0; r < Rings; r++) begin
      if (ring_size[r] != 0 && addr >= ring_base[r] && addr < ring_base[r] + 16 * ring_size[r])
        return r;
    end
    return -1;
  endfunction

  function automatic bit any_ring();
    for (int r = 0; r < Rings; r++) if (ring_size[r] != 0) return 1;
    return 0;
  endfunction

  // Data beats taken or offered beyond those of the accepted addresses
  function automatic bit w_ahead(bit wvalid);
    int needed = 0;
    foreach (aw_queue[i]) needed += aw_queue[i].len + 1;
    return w_queue.size() > needed || (w_queue.size() == needed && wvalid);
  endfunction

  // Called by the testbench when a resume of the ring is written
  function automatic void resume(int ring);
    halted[ring] = 0;
  endfunction

  // Called by the testbench in the access phase of a context reset
  function automatic void close_ring(int ring, bit aw_offered);
    halted[ring] = 0;
    ring_closed[ring] = 1;
    close_grace[ring] = aw_offered && ring_of(64'(awaddr_i)) == ring;
    close_edge[ring] = last_edge;
    unread_first[ring] = 0;
    unread_count[ring] = 0;
  endfunction

  function automatic void set_ring_stall(int ring, int unsigned aw, int unsigned w, int unsigned b);
    ring_stall_set[ring] = 1;
    ring_aw_stall[ring]  = aw;
    ring_w_stall[ring]   = w;
    ring_b_delay[ring]   = b;
  endfunction

  // Called by the testbench when the ring is set up again
  function automatic void open_ring(int ring);
    ring_closed[ring] = 0;
    close_grace[ring] = 0;
  endfunction

  // ==========================================================================
  // Burst checks
  // ==========================================================================

  function automatic int check_burst(burst_t b);
    longint unsigned last_byte;
    longint unsigned offset;
    int unsigned index;
    int ring;
    last_byte = b.addr + 16 * (b.len + 1) - 1;
    if (b.addr[3:0] != 0) $fatal(1, "AW address %h not aligned to 16 bytes", b.addr);
    if (b.len > 15) $fatal(1, "AW burst of %0d beats", b.len + 1);
    if ((b.addr >> 12) != (last_byte >> 12)) $fatal(1, "AW burst at %h crosses 4 KB", b.addr);
    ring = ring_of(b.addr);
    if (ring < 0) begin
      if (any_ring()) $fatal(1, "AW burst at %h len %0d outside every ring", b.addr, b.len);
      return -1;
    end
    if (last_byte >= ring_base[ring] + 16 * ring_size[ring])
      $fatal(
          1,
          "AW burst at %h len %0d leaves ring %0d at %h size %0d",
          b.addr,
          b.len,
          ring,
          ring_base[ring],
          ring_size[ring]
      );
    for (int i = 0; i <= b.len; i++) begin
      offset = (b.addr - ring_base[ring]) / 16 + i;
      index  = (int'(offset) + ring_size[ring] - unread_first[ring]) % ring_size[ring];
      if (index < unread_count[ring])
        $fatal(1, "write to slot %0d of ring %0d that the host has not read", offset, ring);
    end
    return ring;
  endfunction

  // The next W beat belongs to a burst whose address has been taken
  function automatic bit w_has_address();
    int needed = 0;
    foreach (aw_queue[i]) needed += aw_queue[i].len + 1;
    return w_queue.size() < needed;
  endfunction

  // Ring of the next W beat, when its address has been taken
  function automatic int w_ring();
    int beats = w_queue.size();
    foreach (aw_queue[i]) begin
      if (beats <= int'(aw_queue[i].len)) return aw_queue[i].ring;
      beats -= aw_queue[i].len + 1;
    end
    return -1;
  endfunction

  // ==========================================================================
  // Channels
  // ==========================================================================

  clocking cb @(posedge clk_i);
    default input #1step;
    input awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awcache_i, awprot_i, awvalid_i;
    input wdata_i, wstrb_i, wlast_i, wvalid_i, bready_i;
  endclocking

  initial begin
    awready_o = 1'b0;
    wready_o  = 1'b0;
    bvalid_o  = 1'b0;
    bresp_o   = 2'b00;
    bid_o     = 4'd0;
  end

  // A reset released at the sampling point would be missed, so every falling
  // edge is remembered.
  bit reset_seen = 0;
  always @(negedge rst_ni) reset_seen = 1;

  // Outputs change 100 ps after the edge, so no DUT clock sees them early.
  always @(cb) begin
    #100ps;
    if (!rst_ni || reset_seen) begin
      reset_seen = 0;
      awready_o = 1'b0;
      wready_o = 1'b0;
      bvalid_o = 1'b0;
      bresp_o = 2'b00;
      bid_o = 4'd0;
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      outstanding = 0;
      foreach (halted[r]) begin
        halted[r] = 0;
        ring_closed[r] = 0;
        close_grace[r] = 0;
      end
      collecting = 0;
      w_hold = 0;
      aw_grace = 0;
      aw_alone_cycles = 0;
      w_alone_cycles = 0;
      cycle = 0;
    end else begin
      cycle++;

      // address
      if (cb.awvalid_i && awready_o) begin
        burst_t b;
        if (cb.awid_i != 0 || cb.awsize_i != 3'd4 || cb.awburst_i != 2'b01 ||
            cb.awcache_i != 4'b0011 || cb.awprot_i != 3'b000)
          $fatal(
              1,
              "AW attributes id %0d size %0d burst %0d cache %b prot %b",
              cb.awid_i,
              cb.awsize_i,
              cb.awburst_i,
              cb.awcache_i,
              cb.awprot_i
          );
        b.addr = 64'(cb.awaddr_i);
        b.len  = cb.awlen_i;
        if (trace) $display("axi %0d AW addr %h len %0d", cycle, b.addr, b.len);
        b.ring = check_burst(b);
        if (collecting && !aw_grace)
          $fatal(1, "AW issued while the responses of a failed report are collected");
        if (b.ring >= 0 && halted[b.ring] && !aw_grace)
          $fatal(1, "AW to ring %0d issued after its error response before resume", b.ring);
        if (b.ring >= 0 && ring_closed[b.ring] && !close_grace[b.ring] &&
            last_edge > close_edge[b.ring])
          $fatal(1, "AW to ring %0d issued after its context reset", b.ring);
        if (b.ring >= 0) begin
          if (!ring_closed[b.ring] || last_edge > close_edge[b.ring]) close_grace[b.ring] = 0;
          last_aw_time[b.ring] = $realtime;
        end
        aw_time[b.addr>>4] = $realtime;
        aw_grace = 0;
        aw_queue.push_back(b);
        outstanding++;
        if (outstanding > MaxOutstanding) $fatal(1, "%0d bursts outstanding", outstanding);
      end

      // data
      if (cb.wvalid_i && wready_o) begin
        beat_t w;
        if (cb.wstrb_i != 16'hFFFF) $fatal(1, "WSTRB %h", cb.wstrb_i);
        w.data = cb.wdata_i;
        w.last = cb.wlast_i;
        if (trace) $display("axi %0d W last %0d", cycle, w.last);
        w_queue.push_back(w);
      end

      // completed bursts
      while (aw_queue.size() != 0 && w_queue.size() > aw_queue[0].len) begin
        burst_t b;
        resp_t  r;
        b = aw_queue.pop_front();
        r.resp = region_resp(b.addr);
        r.addr = b.addr;
        r.len = b.len;
        r.ring = b.ring;
        for (int i = 0; i <= b.len; i++) begin
          beat_t w;
          w = w_queue.pop_front();
          if (w.last != (i == b.len))
            $fatal(1, "WLAST on beat %0d of a %0d-beat burst", i, b.len + 1);
          if (r.resp == 2'b00) mem[(b.addr>>4)+i] = w.data;
        end
        r.due = cycle + $urandom_range((b.ring >= 0 && ring_stall_set[b.ring]) ?
                                       ring_b_delay[b.ring] : b_delay_max, 1);
        b_queue.push_back(r);
        bursts++;
        if (r.resp != 2'b00) error_bursts++;
      end

      // response
      if (bvalid_o && cb.bready_i) begin
        resp_t r;
        if (trace) $display("axi %0d B resp %0d", cycle, bresp_o);
        r = b_queue.pop_front();
        if (r.ring >= 0) last_resp_time[r.ring] = $realtime;
        if (r.resp != 2'b00) begin
          if (r.ring >= 0) halted[r.ring] = 1;
          if (!collecting) aw_grace = (cb.awvalid_i && !awready_o) || w_ahead(cb.wvalid_i);
          collecting = 1;
        end
        outstanding--;
        if (outstanding == 0 && !w_ahead(1'b0)) collecting = 0;
        bvalid_o = 1'b0;
      end
      if (!(bvalid_o && !cb.bready_i)) begin
        if (b_queue.size() != 0 && b_queue[0].due <= cycle && !(bvalid_o && cb.bready_i)) begin
          bvalid_o = 1'b1;
          bresp_o  = b_queue[0].resp;
        end
      end

      // Ready of the ring that the next address or data beat goes to. The
      // address is looked at after the edge, as a ready that depends on valid.
      begin
        int aw_ring;
        int data_ring;
        aw_ring = awvalid_i ? ring_of(64'(awaddr_i)) : -1;
        data_ring = w_ring();
        awready_o = ($urandom_range(99, 0) >= ((aw_ring >= 0 && ring_stall_set[aw_ring]) ?
                                               ring_aw_stall[aw_ring] : aw_stall));
        wready_o = !w_hold && ($urandom_range(99, 0) >= ((data_ring >= 0 && ring_stall_set[data_ring
                                                          ]) ? ring_w_stall[data_ring] : w_stall));
        if (aw_wait_w && !wvalid_i && !w_ahead(1'b0)) awready_o = 1'b0;
        if (w_wait_aw && !w_has_address()) wready_o = 1'b0;
      end

      // A manager must not wait for AWREADY or WREADY before it raises the
      // other valid (IHI 0022 A3.3.1). Under a write-first order this shows
      // at the ports as one valid held alone while the ready it waits for
      // is held low for want of the other valid.
      if (aw_wait_w && cb.awvalid_i && !cb.wvalid_i && !w_ahead(1'b0)) aw_alone_cycles++;
      else aw_alone_cycles = 0;
      if (w_wait_aw && cb.wvalid_i && !cb.awvalid_i && !w_has_address()) w_alone_cycles++;
      else w_alone_cycles = 0;
      if (aw_alone_cycles > ValidWaitLimit)
        $fatal(
            1,
            "AWVALID held %0d cycles with WVALID low while AWREADY waits for WVALID",
            aw_alone_cycles
        );
      if (w_alone_cycles > ValidWaitLimit)
        $fatal(
            1,
            "WVALID held %0d cycles without an address while WREADY waits for AWVALID",
            w_alone_cycles
        );
    end
  end

endmodule
