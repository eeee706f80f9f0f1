// ============================================================================
// tb_lnt_beam.sv : beam datapath unit testbench from a command file
// ============================================================================

`timescale 1ns / 1ps

module tb_lnt_beam
  import lnt_prach_pkg::*;
#(
    parameter int unsigned NumStreams  = 16,
    parameter int unsigned NumContexts = 4
);

  localparam realtime ClockHalf = 1.176ns;
  localparam realtime DriveSkew = 100ps;
  localparam int unsigned DrainLimit = 64;
  localparam int unsigned BeatWaitLimit = 1000;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;

  always #(ClockHalf) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  weight_req_t                                 weight_req;
  logic        [WeightAddrW-1:0]               waddr          [NumContexts];
  logic        [   ApbDataW-1:0]               weight_rdata;
  logic                                        weight_rvalid;
  logic        [ WeightSets-1:0]               weight_ready   [NumContexts];
  logic        [ WeightSets-1:0][MaxPorts-1:0] weight_written [NumContexts];
  logic                                        weight_clk_req;
  logic                                        occ_start;
  beam_occ_t                                   occ;
  logic                                        beat_valid;
  logic                                        beat_ready;
  beam_beat_t                                  beat;
  logic                                        busy;
  logic                                        clk_req;
  stream_exp_t                                 beam_exp;
  buf_req_t                                    buf_req        [ NumStreams];
  buf_word_t                                   buf_rdata      [ NumStreams];

  lnt_beam #(
      .NumStreams (NumStreams),
      .NumContexts(NumContexts)
  ) dut (
      .rst_ni          (rst_n),
      .clk_beam_i      (clk),
      .clk_weight_i    (clk),
      .weight_req_i    (weight_req),
      .waddr_o         (waddr),
      .weight_rdata_o  (weight_rdata),
      .weight_rvalid_o (weight_rvalid),
      .weight_ready_o  (weight_ready),
      .weight_written_o(weight_written),
      .weight_clk_req_o(weight_clk_req),
      .occ_start_i     (occ_start),
      .occ_i           (occ),
      .beat_valid_i    (beat_valid),
      .beat_ready_o    (beat_ready),
      .beat_i          (beat),
      .busy_o          (busy),
      .clk_req_o       (clk_req),
      .beam_exp_o      (beam_exp),
      .buf_req_o       (buf_req),
      .buf_rdata_i     (buf_rdata)
  );

  // ==========================================================================
  // Occasion buffer model of the ingress half
  // ==========================================================================

  // Read data follows a read request by one cycle, as from lnt_ram_sp. Every
  // write of an occasion is recorded, so that the dump can find stray writes.
  buf_word_t mem[NumStreams][BankDepth];
  bit written[NumStreams][BankDepth];
  longint unsigned writes = 0;
  longint unsigned reads = 0;

  always @(posedge clk) begin
    for (int b = 0; b < NumStreams; b++) begin
      if (rst_n && buf_req[b].en) begin
        if (buf_req[b].addr >= BankDepth)
          $fatal(1, "bank %0d address %0d beyond the bank", b, buf_req[b].addr);
        if (buf_req[b].we) begin
          mem[b][buf_req[b].addr] <= buf_req[b].wdata;
          written[b][buf_req[b].addr] = 1;
          writes++;
        end else begin
          buf_rdata[b] <= mem[b][buf_req[b].addr];
          reads++;
        end
      end
    end
  end

  // ==========================================================================
  // Port checks
  // ==========================================================================

  logic data_re_q = 1'b0;
  always @(posedge clk) data_re_q <= rst_n && weight_req.data_re;

  assert property (@(posedge clk) disable iff (!rst_n) weight_rvalid == data_re_q)
  else
    $fatal(
        1,
        "weight_rvalid_o %0d, a read was %0spresented one cycle before",
        weight_rvalid,
        data_re_q ? "" : "not "
    );

  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && beat_ready |=>
                   !(beat_valid && beat_ready))
  else $fatal(1, "beats accepted in two consecutive cycles");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {beat_ready, busy, clk_req, weight_clk_req, weight_rvalid}
  ))
  else $fatal(1, "control output unknown");

  // ==========================================================================
  // Weight requests
  // ==========================================================================

  int out_fd;
  bit background = 0;
  int background_gap = 5;
  int background_ctx = 0;
  semaphore weight_lock = new(1);

  task automatic step();
    @(posedge clk);
    #(DriveSkew);
  endtask

  // One request for one cycle; a read logs the data returned one cycle later.
  // Requests are at least two cycles apart, as APB transfers are.
  task automatic weight_access(input weight_req_t req);
    weight_lock.get(1);
    weight_req = req;
    step();
    weight_req = '0;
    if (req.data_re) begin
      @(negedge clk);
      if (!weight_rvalid) $fatal(1, "no weight_rvalid_o one cycle after the read");
      $fdisplay(out_fd, "R %08h", weight_rdata);
    end
    step();
    weight_lock.put(1);
  endtask

  // reads at random intervals while beats stream
  initial begin
    weight_req_t req;
    forever begin
      if (!background) @(posedge clk);
      else begin
        repeat ($urandom_range(background_gap, 0)) step();
        if (background) begin
          req = '0;
          req.ctx = context_t'(background_ctx);
          req.data_re = 1'b1;
          weight_access(req);
        end
      end
    end
  end

  // Weight accesses of another context that run beside the beats of an
  // occasion, queued by SQ and started by BGS
  weight_req_t side_queue[$];
  int side_gaps[$];
  int side_pending = 0;

  task automatic run_side_queue();
    while (side_queue.size() != 0) begin
      repeat (side_gaps.pop_front()) step();
      weight_access(side_queue.pop_front());
      side_pending--;
    end
  endtask

  // ==========================================================================
  // Beats
  // ==========================================================================

  longint unsigned first_accept;
  longint unsigned last_accept;
  int unsigned accepted;
  int unsigned rows_seen;

  task automatic send_beat(input beam_beat_t value, input int gap);
    int unsigned waited;
    repeat (gap) step();
    beat = value;
    beat_valid = 1'b1;
    waited = 0;
    forever begin
      @(posedge clk);
      if (beat_ready) break;
      waited++;
      if (waited > BeatWaitLimit) $fatal(1, "beat not taken within %0d cycles", BeatWaitLimit);
      #(DriveSkew);
    end
    if (accepted == 0) first_accept = cycle;
    last_accept = cycle;
    accepted++;
    if (value.row_start) rows_seen++;
    #(DriveSkew);
    beat_valid = 1'b0;
  endtask

  // Waits for the drain, then writes the beam exponents and the words of every
  // beam row of the occasion. A write outside those rows is an error.
  task automatic dump(input int rows, input int row_beats, input int beams);
    longint unsigned drain;
    bit in_rows[NumStreams][BankDepth];
    drain = 0;
    @(negedge clk);
    while (busy) begin
      @(negedge clk);
      drain++;
      if (drain > 10_000) $fatal(1, "busy_o stays high");
    end
    drain = cycle - last_accept;
    $fdisplay(out_fd, "T %0d %0d %0d %0d", accepted, rows_seen, last_accept - first_accept + 1,
              drain);
    $display("occasion: %0d beats, %0d rows accepted in %0d cycles, drain %0d cycles", accepted,
             rows_seen, last_accept - first_accept + 1, drain);
    if (drain > DrainLimit) $fatal(1, "drain of %0d cycles above %0d", drain, DrainLimit);
    foreach (in_rows[b, a]) in_rows[b][a] = 0;
    for (int r = 0; r < rows; r++) begin
      for (int j = 0; j < row_beats; j++) begin
        int bank = r % NumStreams;
        int word = (r / NumStreams) * row_beats + j;
        in_rows[bank][word] = 1;
        $fdisplay(out_fd, "M %0d %0d %032h", r, j, mem[bank][word]);
      end
    end
    foreach (written[b, a])
      if (written[b][a] && !in_rows[b][a])
        $fatal(1, "write outside the beam rows: bank %0d word %0d", b, a);
    for (int b = 0; b < beams; b++) $fdisplay(out_fd, "X %0d %0d", b, beam_exp[b]);
  endtask

  // ==========================================================================
  // Command file
  // ==========================================================================

  initial begin
    string path;
    string out_path;
    string line;
    string op;
    int fd;
    int count;
    int a;
    int b;
    int c;
    int d;
    int e;
    int f;
    int g;
    int h;
    logic [127:0] data;
    logic [31:0] value;
    logic [31:0] word;
    logic [127:0] written_hex;
    weight_req_t req;
    beam_beat_t next;
    bit done = 0;

    weight_req = '0;
    occ_start = 1'b0;
    occ = '0;
    beat_valid = 1'b0;
    beat = '0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "no +out");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    out_fd = $fopen(out_path, "w");
    // falling edge after time zero, so that the asynchronous reset is seen
    #(ClockHalf / 4);
    rst_n = 1'b0;
    repeat (4) step();
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) step();

    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%s", op) != 1) continue;
      case (op)
        "#": ;
        "RST": begin
          // the next command falls into the first cycle after the release
          void'($sscanf(line, "RST %d", count));
          rst_n = 1'b0;
          repeat (count) step();
          @(negedge clk);
          rst_n = 1'b1;
          @(posedge clk);
          #(DriveSkew);
        end
        "IDLE": begin
          void'($sscanf(line, "IDLE %d", count));
          repeat (count) step();
        end
        "W": begin
          // context addr_we data_we data_re ready_set wdata strb
          void'($sscanf(line, "W %d %d %d %d %d %h %h", f, a, b, c, d, value, e));
          req = '0;
          req.ctx = context_t'(f);
          req.addr_we = a[0];
          req.data_we = b[0];
          req.data_re = c[0];
          req.ready_set = d[1:0];
          req.wdata = value;
          req.strb = e[3:0];
          weight_access(req);
        end
        "CHK": begin
          // context, then waddr ready written flags of set 1 and set 0
          void'($sscanf(line, "CHK %d %h %h %h", f, value, a, written_hex));
          if (f >= NumContexts) $fatal(1, "context %0d beyond NumContexts", f);
          @(negedge clk);
          if (waddr[f] !== value[WeightAddrW-1:0] || weight_ready[f] !== a[1:0] ||
              weight_written[f] !== written_hex)
            $fatal(
                1,
                "weight state of context %0d: WADDR %h ready %b written %h, expected %h %b %h",
                f,
                waddr[f],
                weight_ready[f],
                weight_written[f],
                value[WeightAddrW-1:0],
                a[1:0],
                written_hex
            );
          step();
        end
        "BG": begin
          void'($sscanf(line, "BG %d %d %d", a, b, c));
          background_gap = b;
          background_ctx = c;
          background = a[0];
          if (!background) begin
            weight_lock.get(1);
            weight_lock.put(1);
          end
        end
        "SQ": begin
          // context addr_we data_we wdata, idle cycles ahead of it
          void'($sscanf(line, "SQ %d %d %d %h %d", f, a, b, value, c));
          req = '0;
          req.ctx = context_t'(f);
          req.addr_we = a[0];
          req.data_we = b[0];
          req.wdata = value;
          req.strb = 4'hF;
          side_queue.push_back(req);
          side_gaps.push_back(c);
          side_pending++;
        end
        "BGS": begin
          fork
            run_side_queue();
          join_none
        end
        "BGSWAIT": begin
          wait (side_pending == 0);
        end
        "OCC": begin
          // half streams_log2 lra context wset
          void'($sscanf(line, "OCC %d %d %d %d %d", a, b, c, e, d));
          occ.half = a[0];
          occ.streams_log2 = b[2:0];
          occ.lra = lra_e'(c[0]);
          occ.ctx = context_t'(e);
          occ.wset = d[0];
          occ_start = 1'b1;
          step();
          occ_start = 1'b0;
          accepted  = 0;
          rows_seen = 0;
          foreach (written[x, y]) written[x][y] = 0;
        end
        "B": begin
          // gap row_start first port symbol beat exponent fit track data
          void'($sscanf(
              line, "B %d %d %d %d %d %d %d %h %d %h", a, b, c, d, e, f, g, h, count, data
          ));
          next = '0;
          next.row_start = b[0];
          next.first = c[0];
          next.port = d[PortW-1:0];
          next.symbol = e[SymbolW-1:0];
          next.beat = f[BeatW-1:0];
          next.exponent = g[InExpW-1:0];
          next.fit = h[SamplesPerBeat-1:0];
          next.track = count[0];
          next.data = data;
          send_beat(next, a);
        end
        "DUMP": begin
          void'($sscanf(line, "DUMP %d %d %d", a, b, c));
          dump(a, b, c);
        end
        "END": begin
          repeat (8) step();
          $fdisplay(out_fd, "C %0d %0d", reads, writes);
          $fclose(out_fd);
          done = 1;
        end
        default: $fatal(1, "bad command: %s", line);
      endcase
      if (done) break;
    end
    if (!done) $fatal(1, "command file ended without END");
    $display("PASS tb_lnt_beam");
    $finish;
  end

endmodule
