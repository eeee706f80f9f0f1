// ============================================================================
// tb_axi_mem.sv : AXI4 write-only memory with stalls and error regions
// ============================================================================

module tb_axi_mem #(
    parameter int unsigned AddrWidth = 40,
    parameter int unsigned MaxOutstanding = 4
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
  } burst_t;

  typedef struct {
    logic [127:0] data;
    bit           last;
  } beat_t;

  typedef struct {
    logic [1:0]      resp;
    longint unsigned due;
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

  // ring geometry and the unread window, kept by the scoreboard
  longint unsigned ring_base;
  int unsigned ring_size;
  int unsigned unread_first;
  int unsigned unread_count;

  bit halted;
  // The burst in progress at an error response must still complete: its
  // address may be waiting, or its data may have started ahead of it.
  bit aw_grace;
  bit trace = 0;
  int unsigned outstanding;
  longint unsigned cycle;
  longint unsigned bursts;
  longint unsigned error_bursts;

  initial begin
    void'($value$plusargs("aw_stall=%d", aw_stall));
    trace = $test$plusargs("trace_axi");
    void'($value$plusargs("w_stall=%d", w_stall));
    void'($value$plusargs("b_delay=%d", b_delay_max));
    foreach (error_size[i]) begin
      error_base[i] = 0;
      error_size[i] = 0;
      error_resp[i] = 2'b00;
    end
    ring_base = 0;
    ring_size = 0;
    unread_first = 0;
    unread_count = 0;
    halted = 0;
    aw_grace = 0;
    bursts = 0;
    error_bursts = 0;
  end

  function automatic logic [127:0] peek(longint unsigned addr);
    if (mem.exists(addr >> 4)) return mem[addr>>4];
    return '0;
  endfunction

  function automatic logic [1:0] region_resp(longint unsigned addr);
    for (int i = 0; i < 4; i++) begin
      if (error_size[i] != 0 && addr >= error_base[i] && addr < error_base[i] + error_size[i])
        return error_resp[i];
    end
    return 2'b00;
  endfunction

  // Data beats taken or offered beyond those of the accepted addresses
  function automatic bit w_ahead(bit wvalid);
    int needed = 0;
    foreach (aw_queue[i]) needed += aw_queue[i].len + 1;
    return w_queue.size() > needed || (w_queue.size() == needed && wvalid);
  endfunction

  // ==========================================================================
  // Burst checks
  // ==========================================================================

  function automatic void check_burst(burst_t b);
    longint unsigned last_byte;
    longint unsigned offset;
    int unsigned index;
    last_byte = b.addr + 16 * (b.len + 1) - 1;
    if (b.addr[3:0] != 0) $fatal(1, "AW address %h not aligned to 16 bytes", b.addr);
    if (b.len > 15) $fatal(1, "AW burst of %0d beats", b.len + 1);
    if ((b.addr >> 12) != (last_byte >> 12)) $fatal(1, "AW burst at %h crosses 4 KB", b.addr);
    if (ring_size != 0) begin
      if (b.addr < ring_base || last_byte >= ring_base + 16 * ring_size)
        $fatal(
            1,
            "AW burst at %h len %0d outside the ring %h size %0d",
            b.addr,
            b.len,
            ring_base,
            ring_size
        );
      for (int i = 0; i <= b.len; i++) begin
        offset = (b.addr - ring_base) / 16 + i;
        index  = (int'(offset) + ring_size - unread_first) % ring_size;
        if (index < unread_count)
          $fatal(1, "write to ring slot %0d that the host has not read", offset);
      end
    end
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
      halted = 0;
      aw_grace = 0;
      cycle = 0;
    end else begin
      cycle++;

      // address
      if (cb.awvalid_i && awready_o) begin
        burst_t b;
        if (halted && !aw_grace) $fatal(1, "AW issued after an error response before resume");
        aw_grace = 0;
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
        check_burst(b);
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
        for (int i = 0; i <= b.len; i++) begin
          beat_t w;
          w = w_queue.pop_front();
          if (w.last != (i == b.len))
            $fatal(1, "WLAST on beat %0d of a %0d-beat burst", i, b.len + 1);
          if (r.resp == 2'b00) mem[(b.addr>>4)+i] = w.data;
        end
        r.due = cycle + $urandom_range(b_delay_max, 1);
        b_queue.push_back(r);
        bursts++;
        if (r.resp != 2'b00) error_bursts++;
      end

      // response
      if (bvalid_o && cb.bready_i) begin
        if (trace) $display("axi %0d B resp %0d", cycle, bresp_o);
        if (bresp_o != 2'b00 && !halted) begin
          halted   = 1;
          aw_grace = (cb.awvalid_i && !awready_o) || w_ahead(cb.wvalid_i);
        end
        void'(b_queue.pop_front());
        outstanding--;
        bvalid_o = 1'b0;
      end
      if (!(bvalid_o && !cb.bready_i)) begin
        if (b_queue.size() != 0 && b_queue[0].due <= cycle && !(bvalid_o && cb.bready_i)) begin
          bvalid_o = 1'b1;
          bresp_o  = b_queue[0].resp;
        end
      end

      awready_o = ($urandom_range(99, 0) >= aw_stall);
      wready_o  = ($urandom_range(99, 0) >= w_stall);
    end
  end

endmodule
