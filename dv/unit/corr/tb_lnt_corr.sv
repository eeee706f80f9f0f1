// ============================================================================
// tb_lnt_corr.sv : correlator unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_lnt_corr;

  import lnt_prach_pkg::*;

  parameter int unsigned NumStreams = 16;
  parameter int unsigned Lanes = (NumStreams == 16) ? 2 : 1;
  // Feeds the inverse FFT and checks its output as well
  parameter bit WithIfft = 1'b0;

  localparam int unsigned Samples = SamplesPerBeat;
  localparam longint unsigned Watchdog = 400_000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #1 clk_i = !clk_i;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------

  logic                       start;
  occ_ctx_t                   ctx;
  logic                       flush;
  logic                       busy;
  logic                       done;
  logic                       read_done;
  buf_req_t                   buf_req    [NumStreams];
  buf_word_t                  buf_rdata  [NumStreams];
  logic       [     RowW-1:0] rexp_row   [     Lanes];
  wexp_t                      rexp       [     Lanes];
  logic                       root_re;
  logic       [RootSlotW-1:0] root_slot;
  logic       [          5:0] root_index;
  logic       [    RootW-1:0] root_value;
  logic                       xf_valid;
  logic                       xf_ready;
  cplx18_t                    xf_data    [     Lanes] [Samples];
  xf_meta_t                   xf_meta;
  logic                       xf_long;
  logic                       xf_first;
  logic                       xf_last;
  logic                       plan_valid;
  logic                       plan_ready;
  plan_item_t                 plan_item;

  lnt_corr #(
      .NumStreams(NumStreams),
      .Lanes     (Lanes)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start),
      .ctx_i       (ctx),
      .flush_i     (flush),
      .busy_o      (busy),
      .done_o      (done),
      .read_done_o (read_done),
      .buf_req_o   (buf_req),
      .buf_rdata_i (buf_rdata),
      .rexp_row_o  (rexp_row),
      .rexp_i      (rexp),
      .root_re_o   (root_re),
      .root_slot_o (root_slot),
      .root_index_o(root_index),
      .root_i      (root_value),
      .xf_valid_o  (xf_valid),
      .xf_ready_i  (xf_ready),
      .xf_data_o   (xf_data),
      .xf_meta_o   (xf_meta),
      .xf_long_o   (xf_long),
      .xf_first_o  (xf_first),
      .xf_last_o   (xf_last),
      .plan_valid_o(plan_valid),
      .plan_ready_i(plan_ready),
      .plan_item_o (plan_item)
  );

  // --------------------------------------------------------------------------
  // Bank, row exponent and root list models
  // --------------------------------------------------------------------------

  buf_word_t bank_mem [NumStreams] [BankDepth];
  wexp_t     rexp_mem [   MaxRows];
  int        root_list[  MaxRoots];

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < NumStreams; bank++) begin
      if (buf_req[bank].en) begin
        if (buf_req[bank].we) $fatal(1, "correlator wrote bank %0d", bank);
        if (32'(buf_req[bank].addr) >= BankDepth) $fatal(1, "address out of range");
        buf_rdata[bank] <= bank_mem[bank][buf_req[bank].addr];
      end
    end
    if (rst_ni && root_re) begin
      if (root_slot != ctx.cfg.root_slot) $fatal(1, "wrong root slot");
      root_value <= RootW'(root_list[root_index]);
    end
  end

  // Registered read, as in the occasion buffer
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      rexp[lane] <= rexp_mem[rexp_row[lane]];
    end
  end

  // --------------------------------------------------------------------------
  // Reference model, sections 7.6 and 7.7
  // --------------------------------------------------------------------------

  int unsigned lra;
  int unsigned streams;
  int          zc_re   [MaxRoots][LraLong];
  int          zc_im   [MaxRoots][LraLong];

  function automatic int round_away(real value);
    if (value >= 0.0) return int'($floor(value + 0.5));
    return -int'($floor(-value + 0.5));
  endfunction

  task automatic build_reference(int roots);
    for (int r = 0; r < roots; r++) begin
      int u;
      int v;
      u = root_list[r];
      v = 0;
      for (int c = 1; c < lra; c++) if ((u * c) % lra == 1) v = c;
      for (int k = 0; k < lra; k++) begin
        longint m;
        longint phi;
        real angle;
        m = (longint'(v) * k) % lra;
        phi = (longint'(u) * ((m * (m + 1)) / 2)) % lra;
        angle = 2.0 * 3.14159265358979323846 * real'(phi) / real'(lra);
        zc_re[r][k] = round_away(32767.0 * $cos(angle));
        zc_im[r][k] = round_away(32767.0 * $sin(angle));
      end
    end
  endtask

  function automatic longint rnd(longint value, int shift);
    if (shift <= 0) return value;
    return (value + (longint'(1) << (shift - 1))) >>> shift;
  endfunction

  function automatic longint sat18(longint value);
    if (value > 131071) return 131071;
    if (value < -131072) return -131072;
    return value;
  endfunction

  // Transform input Z(k) of root entry r, group g, whitened row a
  function automatic void expected_z(int r, int g, int a, int k, output int re, output int im);
    int row;
    int subcarrier;
    buf_word_t word;
    int f;
    longint wr;
    longint wi;
    if (k >= lra) begin
      re = 0;
      im = 0;
      return;
    end
    row = g * int'(ctx.cfg.ncoh) * streams + a;
    subcarrier = int'(ctx.cfg.kbar) + k;
    word = bank_mem[row%NumStreams][(row/NumStreams)*row_beats(ctx.cfg.lra)+subcarrier/4];
    f = rexp_mem[g*streams+a];
    wr = rnd(longint'(word.sample[subcarrier%4].i), f - int'(word.exponent));
    wi = rnd(longint'(word.sample[subcarrier%4].q), f - int'(word.exponent));
    re = int'(sat18(rnd(wr * zc_re[r][k] + wi * zc_im[r][k], 13)));
    im = int'(sat18(rnd(wi * zc_re[r][k] - wr * zc_im[r][k], 13)));
  endfunction

  // --------------------------------------------------------------------------
  // Occasion setup
  // --------------------------------------------------------------------------

  function automatic iq15_t full_scale();
    iq15_t value;
    value.i = $urandom_range(0, 1) ? 15'sd16383 : -15'sd16384;
    value.q = $urandom_range(0, 1) ? 15'sd16383 : -15'sd16384;
    return value;
  endfunction

  task automatic fill_occasion();
    int beats;
    beats = int'(row_beats(ctx.cfg.lra));
    lra = int'(lra_length(ctx.cfg.lra));
    streams = 1 << ctx.cfg.streams_log2;
    // Everything outside the sequence of a whitened row is full scale
    for (int bank = 0; bank < NumStreams; bank++) begin
      for (int addr = 0; addr < BankDepth; addr++) begin
        for (int pos = 0; pos < Samples; pos++) bank_mem[bank][addr].sample[pos] = full_scale();
        bank_mem[bank][addr].exponent = WordExpW'($urandom_range(0, 31));
        bank_mem[bank][addr].pad = '0;
      end
    end
    for (int i = 0; i < MaxRows; i++) rexp_mem[i] = WordExpW'($urandom_range(0, 31));
    for (int g = 0; g < int'(ctx.cfg.groups); g++) begin
      for (int a = 0; a < int'(streams); a++) begin
        int row;
        int f;
        row = g * int'(ctx.cfg.ncoh) * streams + a;
        f = $urandom_range(0, 24);
        rexp_mem[g*streams+a] = WordExpW'(f);
        for (int t = 0; t < beats; t++) begin
          int addr;
          addr = (row / NumStreams) * beats + t;
          bank_mem[row%NumStreams][addr].exponent = WordExpW'($urandom_range(f > 8 ? f - 8 : 0, f));
          for (int pos = 0; pos < Samples; pos++) begin
            int subcarrier;
            subcarrier = 4 * t + pos;
            if (subcarrier >= int'(ctx.cfg.kbar) && subcarrier < int'(ctx.cfg.kbar) + lra) begin
              if ($urandom_range(0, 9) == 0) begin
                bank_mem[row%NumStreams][addr].sample[pos] = full_scale();
              end else begin
                bank_mem[row%NumStreams][addr].sample[pos].i = MantW'($urandom);
                bank_mem[row%NumStreams][addr].sample[pos].q = MantW'($urandom);
              end
            end
          end
        end
      end
    end
    for (int r = 0; r < MaxRoots; r++) root_list[r] = $urandom_range(1, lra - 1);
    build_reference(int'(ctx.cfg.roots));
  endtask

  // --------------------------------------------------------------------------
  // Restricted walks, expected from the model and the walk rules
  // --------------------------------------------------------------------------

  typedef struct {
    cs_set_e    cs_set;
    int         ncs;
    int         preambles;
    int         roots[$];
    int         zones[$];
    plan_item_t items[$];
  } walk_t;

  walk_t       walks           [       $];
  // Correlated roots in walk order, each one pointing at the next
  int          walk_first;
  int          walk_next       [MaxRoots];
  int          walk_last;
  int          walk_correlated;
  plan_item_t  item_queue      [       $];
  int unsigned item_pct;
  int unsigned items_got;
  int unsigned occasions = 0;
  bit          end_seen;

  task automatic read_walks();
    string path;
    int fd;
    int count;
    int value[9];
    if (!$value$plusargs("walks=%s", path)) $fatal(1, "no +walks");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    void'($fscanf(fd, "%d", count));
    for (int w = 0; w < count; w++) begin
      walk_t walk;
      int roots;
      int walked;
      int items;
      void'($fscanf(fd, "%d %d %d %d %d %d", value[0], value[1], value[2], roots, walked, items));
      walk.cs_set = cs_set_e'(value[0]);
      walk.ncs = value[1];
      walk.preambles = value[2];
      for (int r = 0; r < roots; r++) begin
        void'($fscanf(fd, "%d", value[0]));
        walk.roots.push_back(value[0]);
      end
      for (int r = 0; r < walked; r++) begin
        void'($fscanf(fd, "%d", value[0]));
        walk.zones.push_back(value[0]);
      end
      for (int i = 0; i < items; i++) begin
        plan_item_t item;
        void'($fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d",
            value[0],
            value[1],
            value[2],
            value[3],
            value[4],
            value[5],
            value[6],
            value[7],
            value[8]
        ));
        item            = '0;
        item.kind       = plan_kind_e'(value[0]);
        item.root       = RootCountW'(value[1]);
        item.roots      = RootCountW'(value[2]);
        item.base       = PreambleW'(value[3]);
        item.zones      = ZoneW'(value[4]);
        item.du         = DuW'(value[5]);
        item.negative   = value[6] != 0;
        item.start      = LraW'(value[7]);
        item.walk_short = value[8] != 0;
        walk.items.push_back(item);
      end
      walks.push_back(walk);
    end
    $fclose(fd);
  endtask

  // Every root of the list is correlated in the unrestricted set
  task automatic plan_walk(int walk_index, int roots);
    int previous;
    walk_first = -1;
    walk_last = roots - 1;
    walk_correlated = 0;
    previous = -1;
    for (int r = 0; r < MaxRoots; r++) walk_next[r] = -1;
    item_queue.delete();
    if (walk_index < 0) begin
      walk_first = 0;
      walk_correlated = roots;
      for (int r = 0; r + 1 < roots; r++) walk_next[r] = r + 1;
      return;
    end
    walk_last = walks[walk_index].zones.size() - 1;
    for (int r = 0; r <= walk_last; r++) begin
      if (walks[walk_index].zones[r] != 0) begin
        if (previous < 0) walk_first = r;
        else walk_next[previous] = r;
        previous = r;
        walk_correlated++;
      end
    end
    foreach (walks[walk_index].items[i]) begin
      plan_item_t item;
      item = walks[walk_index].items[i];
      item.entry = ctx.cfg.entry;
      item_queue.push_back(item);
    end
  endtask

  always_ff @(posedge clk_i) begin
    if (rst_ni) plan_ready <= ($urandom_range(0, 99) < item_pct);
    else plan_ready <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (mon_clear) begin
      items_got <= 0;
      end_seen  <= 1'b0;
    end else if (rst_ni && plan_valid && plan_ready) begin
      if (!checking) $fatal(1, "plan item outside a checked occasion");
      if (items_got >= item_queue.size()) $fatal(1, "plan item beyond the end: %p", plan_item);
      if (plan_item != item_queue[items_got]) begin
        $fatal(1, "plan item %0d: %p, expected %p", items_got, plan_item, item_queue[items_got]);
      end
      items_got <= items_got + 1;
      if (plan_item.kind == PLAN_END) end_seen <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Monitor
  // --------------------------------------------------------------------------

  bit              checking;
  bit              mon_clear;
  int              mon_root;
  int              mon_group;
  int              mon_stream;
  int              mon_beat;
  longint unsigned transforms;
  longint unsigned cycle = 0;
  int unsigned     ready_pct;
  bit              stall_q;
  cplx18_t         data_q       [Lanes][Samples];
  xf_meta_t        meta_q;

  logic            random_ready;

  always_ff @(posedge clk_i) begin
    if (rst_ni) random_ready <= ($urandom_range(0, 99) < ready_pct);
    else random_ready <= 1'b0;
  end

  // --------------------------------------------------------------------------
  // Inverse FFT and its exact model
  // --------------------------------------------------------------------------

  localparam int unsigned Ring = 16;

  longint          ring_re         [Ring] [Lanes][NfftLong];
  longint          ring_im         [Ring] [Lanes][NfftLong];
  xf_meta_t        ring_meta       [Ring];
  int unsigned     ring_points     [Ring];
  int unsigned     ring_head;
  int unsigned     ring_tail;
  longint unsigned ifft_transforms;

  function automatic void twiddle(int index, int points, output longint re, output longint im);
    real angle;
    angle = 2.0 * 3.14159265358979323846 * real'(index) / real'(points);
    re = longint'(round_away(65536.0 * $cos(angle)));
    im = longint'(round_away(65536.0 * $sin(angle)));
  endfunction

  // Radix-2^2 decimation in frequency with the output in bin order
  task automatic ifft_exact(int points, inout longint re[NfftLong], inout longint im[NfftLong]);
    longint x_re[NfftLong];
    longint x_im[NfftLong];
    int stages;
    stages = $clog2(points);
    for (int n = 0; n < points; n++) begin
      x_re[n] = re[n];
      x_im[n] = im[n];
    end
    for (int stage = 0; stage < stages; stage++) begin
      int span;
      span = points >> (stage + 1);
      for (int base = 0; base < points; base += 2 * span) begin
        for (int i = 0; i < span; i++) begin
          longint a_re, a_im, b_re, b_im, d_re, d_im, t_re, t_im;
          a_re = x_re[base+i];
          a_im = x_im[base+i];
          b_re = x_re[base+i+span];
          b_im = x_im[base+i+span];
          x_re[base+i] = (a_re + b_re + 1) >>> 1;
          x_im[base+i] = (a_im + b_im + 1) >>> 1;
          d_re = sat18((a_re - b_re + 1) >>> 1);
          d_im = sat18((a_im - b_im + 1) >>> 1);

          // Even stage: the lower half of each difference block turns by +j
          if (stage % 2 == 0 && i >= span / 2) begin
            x_re[base+i+span] = -d_im;
            x_im[base+i+span] = d_re;
          end else begin
            x_re[base+i+span] = d_re;
            x_im[base+i+span] = d_im;
          end
        end
      end

      // Odd stage: twiddle of the pair, blocks of four spans
      if (stage % 2 == 1) begin
        for (int n = 0; n < points; n++) begin
          longint p_re, p_im, t_re, t_im;
          int offset, q, k;
          offset = n % (4 * span);
          q = offset % span;
          case (offset / span)
            1: k = 2;
            2: k = 1;
            3: k = 3;
            default: k = 0;
          endcase
          twiddle((k * q) << (stage - 1), points, t_re, t_im);
          p_re = x_re[n];
          p_im = x_im[n];
          x_re[n] = sat18(rnd(p_re * t_re - p_im * t_im, 16));
          x_im[n] = sat18(rnd(p_re * t_im + p_im * t_re, 16));
        end
      end
    end
    for (int n = 0; n < points; n++) begin
      int j;
      j = 0;
      for (int b = 0; b < stages; b++) j |= ((n >> b) & 1) << (stages - 1 - b);
      re[n] = x_re[j];
      im[n] = x_im[j];
    end
  endtask

  logic                    ifft_busy;
  logic                    ifft_in_ready;
  logic                    ifft_out_valid;
  logic                    ifft_out_ready;
  cplx18_t                 ifft_out_data  [Lanes][Samples];
  logic     [PdpWordW-1:0] ifft_out_word;
  xf_meta_t                ifft_out_meta;
  logic                    ifft_out_first;
  logic                    ifft_out_last;

  if (WithIfft) begin : gen_ifft
    lnt_ifft #(
        .Lanes(Lanes)
    ) u_ifft (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .busy_o     (ifft_busy),
        .in_valid_i (xf_valid),
        .in_ready_o (ifft_in_ready),
        .in_data_i  (xf_data),
        .in_meta_i  (xf_meta),
        .in_long_i  (xf_long),
        .in_first_i (xf_first),
        .in_last_i  (xf_last),
        .out_valid_o(ifft_out_valid),
        .out_ready_i(ifft_out_ready),
        .out_data_o (ifft_out_data),
        .out_word_o (ifft_out_word),
        .out_meta_o (ifft_out_meta),
        .out_first_o(ifft_out_first),
        .out_last_o (ifft_out_last)
    );
    assign xf_ready = ifft_in_ready;
    assign ifft_out_ready = random_ready;
  end else begin : gen_direct
    assign xf_ready = random_ready;
    assign ifft_busy = 1'b0;
    assign ifft_in_ready = 1'b0;
    assign ifft_out_valid = 1'b0;
    assign ifft_out_ready = 1'b0;
    assign ifft_out_word = '0;
    assign ifft_out_meta = '0;
    assign ifft_out_first = 1'b0;
    assign ifft_out_last = 1'b0;
    always_comb ifft_out_data = '{default: '0};
  end

  int unsigned ifft_beat;
  bit          ifft_seen [NfftLong / Samples];

  always_ff @(posedge clk_i) begin
    if (mon_clear) begin
      ring_head <= 0;
      ifft_transforms <= 0;
      ifft_beat <= 0;
      for (int w = 0; w < NfftLong / Samples; w++) ifft_seen[w] <= 1'b0;
    end else if (ifft_out_valid && ifft_out_ready) begin
      int unsigned slot;
      int unsigned beats;
      slot  = ring_head % Ring;
      beats = ring_points[slot] / Samples;
      if (ring_head == ring_tail) $fatal(1, "inverse FFT output without a transform");
      if (ifft_out_meta != ring_meta[slot]) $fatal(1, "inverse FFT meta %p", ifft_out_meta);
      if (ifft_seen[ifft_out_word] || 32'(ifft_out_word) >= beats) begin
        $fatal(1, "inverse FFT word %0d repeated or out of range", ifft_out_word);
      end
      ifft_seen[ifft_out_word] <= 1'b1;
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int pos = 0; pos < Samples; pos++) begin
          int bin;
          bin = 32'(ifft_out_word) * Samples + pos;
          if (longint'(ifft_out_data[lane][pos].re) != ring_re[slot][lane][bin] ||
              longint'(ifft_out_data[lane][pos].im) != ring_im[slot][lane][bin]) begin
            $fatal(1, "inverse FFT lane %0d bin %0d: got (%0d, %0d) expected (%0d, %0d)", lane,
                   bin, int'(ifft_out_data[lane][pos].re), int'(ifft_out_data[lane][pos].im),
                   ring_re[slot][lane][bin], ring_im[slot][lane][bin]);
          end
        end
      end
      if (ifft_out_last != (ifft_beat + 1 == beats)) $fatal(1, "inverse FFT last flag wrong");
      if (ifft_beat + 1 == beats) begin
        ifft_beat <= 0;
        ring_head <= ring_head + 1;
        ifft_transforms <= ifft_transforms + 1;
        for (int w = 0; w < NfftLong / Samples; w++) ifft_seen[w] <= 1'b0;
      end else begin
        ifft_beat <= ifft_beat + 1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog expired");
    stall_q <= rst_ni && xf_valid && !xf_ready && !flush;
    data_q  <= xf_data;
    meta_q  <= xf_meta;
    if (stall_q && (!xf_valid || xf_data != data_q || xf_meta != meta_q)) begin
      $fatal(1, "output changed while stalled");
    end
    if (mon_clear) begin
      ring_tail  <= 0;
      mon_root   <= walk_first;
      mon_group  <= 0;
      mon_stream <= 0;
      mon_beat   <= 0;
      transforms <= 0;
    end else if (xf_valid && xf_ready && checking) begin
      int beats;
      bit last_pair;
      xf_meta_t expected;
      beats = (lra == LraLong) ? NfftLong / Samples : NfftShort / Samples;
      last_pair = (mon_stream + Lanes >= streams);
      expected = '0;
      expected.entry = ctx.cfg.entry;
      expected.order = ctx.cfg.order;
      expected.root = RootCountW'(mon_root);
      expected.group = SymbolW'(mon_group);
      expected.stream = StreamW'(mon_stream);
      expected.lane1_valid = (Lanes == 2) && (streams > 1);
      expected.exp_lane0 = rexp_mem[mon_group*streams+mon_stream];
      expected.exp_lane1 = expected.lane1_valid ? rexp_mem[mon_group*streams+mon_stream+1] : '0;
      expected.last_of_root = last_pair && (mon_group + 1 == int'(ctx.cfg.groups));
      expected.last_of_occasion = expected.last_of_root && (mon_root == walk_last);
      if (xf_meta != expected) begin
        $fatal(1, "meta %p, expected %p", xf_meta, expected);
      end
      if (xf_long != (lra == LraLong)) $fatal(1, "long flag wrong");
      if (xf_first != (mon_beat == 0) || xf_last != (mon_beat + 1 == beats)) begin
        $fatal(1, "first/last wrong at beat %0d", mon_beat);
      end
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int pos = 0; pos < Samples; pos++) begin
          int re;
          int im;
          if (lane == 0 || expected.lane1_valid) begin
            expected_z(mon_root, mon_group, mon_stream + lane, mon_beat * Samples + pos, re, im);
          end else begin
            re = 0;
            im = 0;
          end
          if (int'(xf_data[lane][pos].re) != re || int'(xf_data[lane][pos].im) != im) begin
            $fatal(
                1,
                "root %0d group %0d stream %0d lane %0d k %0d: got (%0d, %0d) expected (%0d, %0d)",
                mon_root, mon_group, mon_stream, lane, mon_beat * Samples + pos,
                int'(xf_data[lane][pos].re), int'(xf_data[lane][pos].im), re, im);
          end
        end
      end
      if (mon_beat + 1 < beats) begin
        mon_beat <= mon_beat + 1;
      end else begin
        mon_beat   <= 0;
        transforms <= transforms + 1;
        if (WithIfft) begin
          int unsigned slot;
          slot = ring_tail % Ring;
          ring_meta[slot]   <= expected;
          ring_points[slot] <= beats * Samples;
          for (int lane = 0; lane < Lanes; lane++) begin
            longint z_re[NfftLong];
            longint z_im[NfftLong];
            for (int k = 0; k < NfftLong; k++) begin
              int re;
              int im;
              re = 0;
              im = 0;
              if (k < beats * Samples && (lane == 0 || expected.lane1_valid)) begin
                expected_z(mon_root, mon_group, mon_stream + lane, k, re, im);
              end
              z_re[k] = re;
              z_im[k] = im;
            end
            ifft_exact(beats * Samples, z_re, z_im);
            for (int k = 0; k < NfftLong; k++) begin
              ring_re[slot][lane][k] <= z_re[k];
              ring_im[slot][lane][k] <= z_im[k];
            end
          end
          ring_tail <= ring_tail + 1;
        end
        if (!last_pair) begin
          mon_stream <= mon_stream + Lanes;
        end else begin
          mon_stream <= 0;
          if (mon_group + 1 < int'(ctx.cfg.groups)) begin
            mon_group <= mon_group + 1;
          end else begin
            mon_group <= 0;
            mon_root  <= walk_next[mon_root];
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Half release point
  // --------------------------------------------------------------------------

  // The half may be handed on after read_done, so no bank or row exponent
  // read may follow it
  int unsigned     read_dones;
  bit              after_read_done;
  int unsigned     root_waits;
  int unsigned     reads;
  longint unsigned last_beat_cycle;
  longint unsigned read_done_cycle;

  always_ff @(posedge clk_i) begin
    if (start) begin
      read_dones <= 0;
      after_read_done <= 1'b0;
      reads <= 0;
      last_beat_cycle <= 0;
      read_done_cycle <= 0;
    end else if (rst_ni) begin
      if (dut.read_issue) reads <= reads + 1;
      if (dut.s0_ctl.valid) last_beat_cycle <= cycle;
      if (read_done) read_done_cycle <= cycle;
      if (read_done) begin
        read_dones <= read_dones + 1;
        after_read_done <= 1'b1;
        if (after_read_done) $fatal(1, "second read_done in one occasion");
      end
      if (after_read_done || read_done) begin
        for (int bank = 0; bank < NumStreams; bank++) begin
          if (buf_req[bank].en) $fatal(1, "bank %0d read after read_done", bank);
        end
        if (dut.s0_ctl.valid) $fatal(1, "row exponent read after read_done");
      end
      if (dut.state_q == lnt_zc_pkg::CORR_WAIT && dut.cur_slot_q.root != '0) begin
        root_waits <= root_waits + 1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  task automatic run_occasion(string name, lra_e lra_sel, int kbar, int streams_log2, int ncoh,
                              int groups, int roots, int ready, int flush_after = 0,
                              bit slow_roots = 1'b0, int walk = -1, int item_ready = 100);
    longint unsigned start_cycle;
    longint unsigned expected_transforms;
    longint unsigned expected_reads;
    string via;
    // A cut transform would stay open in the inverse FFT
    if (WithIfft && flush_after != 0) return;
    ctx = '0;
    ctx.cfg.tag = 8'($urandom);
    ctx.cfg.entry = entry_t'($urandom);
    ctx.cfg.order = SeqW'(16'hFFFE + occasions);
    occasions++;
    ctx.cfg.lra = lra_sel;
    ctx.cfg.kbar = KbarW'(kbar);
    ctx.cfg.streams_log2 = 3'(streams_log2);
    ctx.cfg.ncoh = SymbolW'(ncoh);
    ctx.cfg.groups = SymbolW'(groups);
    ctx.cfg.symbols = SymbolW'(ncoh * groups);
    ctx.cfg.roots = RootCountW'(roots);
    ctx.cfg.root_slot = RootSlotW'($urandom_range(0, 16));
    if (walk >= 0) begin
      ctx.cfg.cs_set = walks[walk].cs_set;
      ctx.cfg.ncs = LraW'(walks[walk].ncs);
      ctx.cfg.preambles = PreambleW'(walks[walk].preambles);
      ctx.cfg.roots = RootCountW'(walks[walk].roots.size());
      roots = walks[walk].roots.size();
    end
    ready_pct = ready;
    item_pct  = item_ready;
    fill_occasion();
    if (walk >= 0) begin
      foreach (walks[walk].roots[r]) root_list[r] = walks[walk].roots[r];
      build_reference(roots);
    end
    plan_walk(walk, roots);
    // Root L - 1 is its own inverse, the longest search of the generator
    if (slow_roots) begin
      for (int r = 0; r < MaxRoots; r++) root_list[r] = lra - 1;
      build_reference(int'(ctx.cfg.roots));
    end
    expected_transforms = longint'(walk_correlated) * groups * ((streams + Lanes - 1) / Lanes);
    expected_reads = expected_transforms * ((int'(ctx.cfg.kbar % 4) + lra - 1) / 4 + 1);
    @(negedge clk_i);
    mon_clear = 1;
    @(negedge clk_i);
    mon_clear = 0;
    checking = 1;
    start = 1;
    start_cycle = cycle;
    @(negedge clk_i);
    start = 0;
    if (flush_after != 0) begin
      repeat (flush_after) @(negedge clk_i);
      flush = 1;
      @(negedge clk_i);
      flush = 0;
      checking = 0;
      if (xf_valid) $fatal(1, "output valid after flush");
      repeat (64) @(negedge clk_i);
      if (busy) $fatal(1, "busy 64 cycles after flush");
      if (plan_valid) $fatal(1, "plan item after flush");
      $display("%-34s flushed after %0d cycles, %0d transforms out", name, flush_after, transforms);
      return;
    end
    while (!done) @(negedge clk_i);
    if (read_dones != 1) $fatal(1, "%0d read_done pulses, expected 1", read_dones);
    @(negedge clk_i);
    if (walk < 0) begin
      if (busy) $fatal(1, "busy after done");
    end else begin
      int guard;
      guard = 0;
      while (busy || !end_seen) begin
        @(negedge clk_i);
        guard++;
        if (guard > 200_000) $fatal(1, "planner items not delivered");
      end
      if (items_got != item_queue.size()) begin
        $fatal(1, "%0d plan items, expected %0d", items_got, item_queue.size());
      end
      if (walks[walk].zones[walk_last] != 0 && read_done_cycle != last_beat_cycle + 1) begin
        $fatal(1, "read_done %0d cycles after the last beat", read_done_cycle - last_beat_cycle);
      end
    end
    if (read_dones != 1) $fatal(1, "%0d read_done pulses, expected 1", read_dones);
    if (reads != expected_reads) $fatal(1, "%0d buffer reads, expected %0d", reads, expected_reads);
    if (WithIfft) begin
      while (ifft_busy) @(negedge clk_i);
      if (ifft_transforms != expected_transforms) begin
        $fatal(1, "%0d inverse FFT outputs, expected %0d", ifft_transforms, expected_transforms);
      end
    end
    if (transforms != expected_transforms) begin
      $fatal(1, "%0d transforms, expected %0d", transforms, expected_transforms);
    end
    via = WithIfft ? ", through the inverse FFT" : "";
    $display("%-34s %4d transforms in %6d cycles (ready %0d%%%s)", name, transforms,
             cycle - start_cycle, ready, via);
    if (walk >= 0) begin
      $display("%-34s %0d of %0d roots walked, %0d correlated, %0d plan items", "", walk_last + 1,
               roots, walk_correlated, items_got);
    end
  endtask

  initial begin
    start = 0;
    flush = 0;
    ctx = '0;
    checking = 0;
    ready_pct = 100;
    root_waits = 0;
    mon_clear = 1;
    item_pct = 100;
    read_walks();
    plan_walk(-1, 1);
    repeat (4) @(negedge clk_i);
    rst_ni = 1;
    repeat (4) @(negedge clk_i);
    if (NumStreams == 16) begin
      run_occasion("139 kbar 2, 16 streams, 12 groups", LRA_139, 2, 4, 1, 12, 4, 100);
      run_occasion("139 kbar 5, 4 streams, ncoh 3", LRA_139, 5, 2, 3, 4, 3, 60);
      run_occasion("139 kbar 3, 1 stream, ncoh 2", LRA_139, 3, 0, 2, 3, 5, 80);
      run_occasion("139 flush", LRA_139, 1, 4, 1, 12, 4, 90, 700);
      run_occasion("839 kbar 7, 16 streams, 2 groups", LRA_839, 7, 4, 1, 2, 2, 70);
      run_occasion("839 kbar 25, 4 streams, ncoh 2", LRA_839, 25, 2, 2, 2, 2, 100);
      run_occasion("839 kbar 22, 1 stream, 1 group", LRA_839, 22, 0, 1, 1, 4, 100);
      run_occasion("839 flush", LRA_839, 13, 3, 1, 2, 2, 100, 300);
      run_occasion("139 kbar 0, 16 streams, after flush", LRA_139, 0, 4, 4, 3, 2, 50);
      run_occasion("139 slowest roots, 1 stream", LRA_139, 0, 0, 1, 1, 6, 100, 0, 1);
      run_occasion("839 slowest roots, 1 stream", LRA_839, 0, 0, 1, 1, 3, 100, 0, 1);
      run_occasion("A skipped in the middle, 1 stream", LRA_839, 7, 0, 1, 1, 0, 100, 0, 0, 0, 100);
      run_occasion("B last roots skipped, 4 streams", LRA_839, 21, 2, 1, 2, 0, 80, 0, 0, 1, 30);
      run_occasion("B no usable root, 16 streams", LRA_839, 2, 4, 1, 2, 0, 100, 0, 0, 2, 60);
      run_occasion("A ended by PREAMBLES, 2 streams", LRA_839, 25, 1, 1, 1, 0, 70, 0, 0, 3, 5);
      run_occasion("B first root skipped, 1 stream", LRA_839, 0, 0, 1, 1, 0, 100, 0, 0, 4, 50);
      run_occasion("A flush in a walk", LRA_839, 3, 0, 1, 1, 0, 100, 700, 0, 0, 50);
      run_occasion("B flush in a skip", LRA_839, 3, 0, 1, 1, 0, 100, 150, 0, 4, 50);
      run_occasion("B flush after the walk", LRA_839, 3, 4, 1, 2, 0, 100, 600, 0, 2, 0);
      run_occasion("839 after restricted flushes", LRA_839, 9, 2, 1, 2, 3, 90);
    end else begin
      run_occasion("139 kbar 2, 4 streams, 12 groups", LRA_139, 2, 2, 1, 12, 4, 100);
      run_occasion("139 kbar 5, 1 stream, ncoh 4", LRA_139, 5, 0, 4, 3, 3, 60);
      run_occasion("139 flush", LRA_139, 4, 2, 1, 12, 2, 90, 500);
      run_occasion("839 kbar 7, 4 streams, 2 groups", LRA_839, 7, 2, 1, 2, 2, 70);
      run_occasion("839 kbar 25, 2 streams, ncoh 2", LRA_839, 25, 1, 2, 2, 2, 100);
      run_occasion("839 kbar 22, 1 stream, 1 group", LRA_839, 22, 0, 1, 1, 3, 100);
      run_occasion("139 slowest roots, 1 stream", LRA_139, 0, 0, 1, 1, 6, 100, 0, 1);
      run_occasion("839 slowest roots, 1 stream", LRA_839, 0, 0, 1, 1, 3, 100, 0, 1);
      run_occasion("A skipped in the middle, 1 stream", LRA_839, 7, 0, 1, 1, 0, 100, 0, 0, 0, 100);
      run_occasion("B last roots skipped, 4 streams", LRA_839, 21, 2, 1, 2, 0, 80, 0, 0, 1, 30);
      run_occasion("B no usable root, 2 streams", LRA_839, 2, 1, 1, 2, 0, 100, 0, 0, 2, 60);
      run_occasion("A ended by PREAMBLES, 2 streams", LRA_839, 25, 1, 1, 1, 0, 70, 0, 0, 3, 5);
      run_occasion("B first root skipped, 1 stream", LRA_839, 0, 0, 1, 1, 0, 100, 0, 0, 4, 50);
      run_occasion("A flush in a walk", LRA_839, 3, 0, 1, 1, 0, 100, 700, 0, 0, 50);
      run_occasion("B flush in a skip", LRA_839, 3, 0, 1, 1, 0, 100, 150, 0, 4, 50);
      run_occasion("839 after restricted flushes", LRA_839, 9, 2, 1, 2, 3, 90);
    end
    // The root preparation is shorter than one transform, so only the
    // restricted walks wait for a root, after each skipped one
    $display("root waits: %0d cycles", root_waits);
    $display("PASS tb_lnt_corr streams=%0d", NumStreams);
    $finish;
  end

endmodule
