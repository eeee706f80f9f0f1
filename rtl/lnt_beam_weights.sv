// ============================================================================
// lnt_beam_weights.sv : weight sets, staging register and weight memory
// ============================================================================

`include "lnt_assert.svh"

module lnt_beam_weights
  import lnt_prach_pkg::*;
#(
    parameter int unsigned NumStreams  = 16,
    parameter int unsigned NumContexts = 4
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // register access
    input  weight_req_t                                 req_i,
    output logic        [WeightAddrW-1:0]               waddr_o       [NumContexts],
    output logic        [   ApbDataW-1:0]               rdata_o,
    output logic                                        rvalid_o,
    output logic        [ WeightSets-1:0]               ready_o       [NumContexts],
    output logic        [ WeightSets-1:0][MaxPorts-1:0] written_o     [NumContexts],
    // row loads
    input  logic                                        load_i,
    input  context_t                                    load_ctx_i,
    input  logic                                        load_set_i,
    input  logic        [      PortW-1:0]               load_port_i,
    output logic                                        load_grant_o,
    output logic        [ NumStreams-1:0][ WeightW-1:0] load_weights_o
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int unsigned BeamBits = $clog2(NumStreams);
  localparam int unsigned SetPortW = 1 + PortW;
  localparam int unsigned Entries = NumContexts * WeightSets * MaxPorts;
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned AddrCountW = SetPortW + BeamBits;
  localparam int unsigned StrobeW = ApbDataW / 8;
  localparam logic [BeamBits-1:0] LastBeam = BeamBits'(NumStreams - 1);

  typedef logic [NumStreams-1:0][WeightW-1:0] port_weights_t;

  // Weight address of every context
  logic                                         set_q          [NumContexts];
  logic          [     PortW-1:0]               port_q         [NumContexts];
  logic          [  BeamBits-1:0]               beam_q         [NumContexts];

  // Addressed context of the request
  logic                                         req_set;
  logic          [     PortW-1:0]               req_port;
  logic          [  BeamBits-1:0]               req_beam;
  port_weights_t                                req_staging;
  logic                                         req_written;
  logic          [AddrCountW-1:0]               count_next;
  logic                                         set_write;
  logic          [     PortW-1:0]               port_write;
  logic          [  BeamBits-1:0]               beam_write;

  // Staging registers and store
  port_weights_t                                staging_q      [NumContexts];
  logic          [   WeightW-1:0]               entry_merged;
  logic                                         store;
  port_weights_t                                store_data;
  logic          [    EntryW-1:0]               entry;

  // Flags
  logic          [WeightSets-1:0][MaxPorts-1:0] written_q      [NumContexts];
  logic          [WeightSets-1:0]               ready_q        [NumContexts];

  // Memory read port
  logic                                         ram_read;
  logic          [    EntryW-1:0]               load_entry;
  logic          [    EntryW-1:0]               ram_raddr;
  port_weights_t                                ram_rdata;
  logic                                         load_written;
  logic                                         rvalid_q;
  logic          [  BeamBits-1:0]               read_beam_q;
  logic                                         read_written_q;
  logic                                         load_written_q;

  // --------------------------------------------------------------------------
  // Addressed context
  // --------------------------------------------------------------------------
  always_comb begin
    req_set      = 1'b0;
    req_port     = '0;
    req_beam     = '0;
    req_staging  = '0;
    req_written  = 1'b0;
    load_written = 1'b0;
    for (int c = 0; c < NumContexts; c++) begin
      if (req_i.ctx == ContextW'(c)) begin
        req_set     = set_q[c];
        req_port    = port_q[c];
        req_beam    = beam_q[c];
        req_staging = staging_q[c];
        req_written = written_q[c][set_q[c]][port_q[c]];
      end
      if (load_ctx_i == ContextW'(c)) begin
        load_written = written_q[c][load_set_i][load_port_i];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Weight address
  // --------------------------------------------------------------------------

  // Beam first, carrying into port and set, wrapping to zero after set 1
  assign count_next = {req_set, req_port, req_beam} + AddrCountW'(1);

  // Byte 0 holds the beam and the low port bits, byte 1 the high port bits
  // and the set. Beam bits above log2(NumStreams) are reserved.
  assign set_write = req_i.strb[1] ? req_i.wdata[10] : req_set;
  assign port_write[5:4] = req_i.strb[1] ? req_i.wdata[9:8] : req_port[5:4];
  assign port_write[3:0] = req_i.strb[0] ? req_i.wdata[7:4] : req_port[3:0];
  assign beam_write = req_i.strb[0] ? req_i.wdata[BeamBits-1:0] : req_beam;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q  <= '{default: 1'b0};
      port_q <= '{default: '0};
      beam_q <= '{default: '0};
    end else begin
      for (int c = 0; c < NumContexts; c++) begin
        if (req_i.ctx == ContextW'(c)) begin
          if (req_i.addr_we) begin
            set_q[c]  <= set_write;
            port_q[c] <= port_write;
            beam_q[c] <= beam_write;
          end else if (req_i.data_we || req_i.data_re) begin
            {set_q[c], port_q[c], beam_q[c]} <= count_next;
          end
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      waddr_o[c] = {set_q[c], port_q[c], BeamSelW'(beam_q[c])};
    end
  end

  // Memory entry of context c, set s and port p is c x 128 + s x 64 + p
  assign entry = EntryW'({req_i.ctx, req_set, req_port});
  assign load_entry = EntryW'({load_ctx_i, load_set_i, load_port_i});

  // --------------------------------------------------------------------------
  // Staging registers
  // --------------------------------------------------------------------------
  always_comb begin
    entry_merged = req_staging[req_beam];
    for (int b = 0; b < StrobeW; b++) begin
      if (req_i.strb[b]) begin
        entry_merged[8*b+:8] = req_i.wdata[8*b+:8];
      end
    end
  end

  // The write of the last beam stores the whole port
  assign store = req_i.data_we && (req_beam == LastBeam);

  always_comb begin
    store_data = req_staging;
    store_data[NumStreams-1] = entry_merged;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staging_q <= '{default: '0};
    end else begin
      for (int c = 0; c < NumContexts; c++) begin
        if (req_i.ctx == ContextW'(c)) begin
          if (store) begin
            staging_q[c] <= '0;
          end else if (req_i.data_we) begin
            staging_q[c][req_beam] <= entry_merged;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Written flags and ready bits
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '{default: '0};
      ready_q   <= '{default: '0};
    end else begin
      for (int c = 0; c < NumContexts; c++) begin
        if (req_i.ctx == ContextW'(c)) begin
          if (store) begin
            written_q[c][req_set][req_port] <= 1'b1;
          end
          if (req_i.data_we) begin
            ready_q[c][req_set] <= 1'b0;
          end else begin
            ready_q[c] <= ready_q[c] | req_i.ready_set;
          end
        end
      end
    end
  end

  assign ready_o = ready_q;
  assign written_o = written_q;

  // --------------------------------------------------------------------------
  // Weight memory
  // --------------------------------------------------------------------------

  // Register reads take the read port first, and a row load waits a cycle
  assign load_grant_o = load_i && !req_i.data_re;
  assign ram_read = req_i.data_re || load_i;
  assign ram_raddr = req_i.data_re ? entry : load_entry;

  lnt_ram_1r1w #(
      .Depth(Entries),
      .Width(NumStreams * WeightW)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (store),
      .waddr_i(entry),
      .wdata_i(store_data),
      .re_i   (ram_read),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // An unwritten port reads as zero, so the memory needs no clearing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_q       <= 1'b0;
      read_beam_q    <= '0;
      read_written_q <= 1'b0;
      load_written_q <= 1'b0;
    end else begin
      rvalid_q <= req_i.data_re;
      if (req_i.data_re) begin
        read_beam_q    <= req_beam;
        read_written_q <= req_written;
      end
      if (load_grant_o) begin
        load_written_q <= load_written;
      end
    end
  end

  assign rvalid_o       = rvalid_q;
  assign rdata_o        = read_written_q ? ram_rdata[read_beam_q] : '0;
  assign load_weights_o = load_written_q ? ram_rdata : '0;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  logic req_any;

  assign req_any = req_i.addr_we || req_i.data_we || req_i.data_re || (|req_i.ready_set);

  `LNT_ASSERT_INIT(StreamsPowerOfTwo_A, (NumStreams >= 2) && (NumStreams == 2 ** BeamBits))
  `LNT_ASSERT_INIT(BeamFieldFits_A, BeamBits <= BeamSelW)
  `LNT_ASSERT_INIT(ContextsRange_A, NumContexts == 1 || NumContexts == 2 || NumContexts == 4)
  `LNT_ASSERT_KNOWN(RequestKnown_A, {req_i.addr_we, req_i.data_we, req_i.data_re, req_i.ready_set,
                                     load_i})
  `LNT_ASSERT(OneAccess_A, $onehot0({req_i.addr_we, req_i.data_we, req_i.data_re, |req_i.ready_set
                                      }))
  `LNT_ASSERT(RequestContextInRange_A, req_any |-> 32'(req_i.ctx) < NumContexts)
  `LNT_ASSERT(LoadContextInRange_A, load_i |-> 32'(load_ctx_i) < NumContexts)
  `LNT_ASSERT(ReadPulse_A, rvalid_q |=> !rvalid_q)
  `LNT_ASSERT(NoLoadOfStoredEntry_A, store && load_grant_o |-> ram_raddr != entry)
  `LNT_COVER(Store_C, store)
  `LNT_COVER(ReadUnwritten_C, req_i.data_re && !req_written)
  `LNT_COVER(LoadWaits_C, load_i && req_i.data_re)
  `LNT_COVER(AddressWraps_C, (req_i.data_we || req_i.data_re) && (count_next == '0))
  `LNT_COVER(StoreBesideLoad_C, store && load_grant_o && load_ctx_i != req_i.ctx)

endmodule
