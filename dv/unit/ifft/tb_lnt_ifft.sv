// ============================================================================
// tb_lnt_ifft.sv : inverse FFT unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_lnt_ifft;

  import lnt_prach_pkg::*;

  parameter int unsigned Lanes = 2;

  localparam int unsigned Samples = SamplesPerBeat;
  localparam int unsigned MaxTransforms = 512;
  localparam longint unsigned Watchdog = 2_000_000;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #1 clk_i = !clk_i;

  logic                    busy;
  logic                    in_valid;
  logic                    in_ready;
  cplx18_t                 in_data   [Lanes][Samples];
  xf_meta_t                in_meta;
  logic                    in_long;
  logic                    in_first;
  logic                    in_last;
  logic                    out_valid;
  logic                    out_ready;
  cplx18_t                 out_data  [Lanes][Samples];
  logic     [PdpWordW-1:0] out_word;
  xf_meta_t                out_meta;
  logic                    out_first;
  logic                    out_last;

  lnt_ifft #(
      .Lanes(Lanes)
  ) dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .busy_o     (busy),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .in_meta_i  (in_meta),
      .in_long_i  (in_long),
      .in_first_i (in_first),
      .in_last_i  (in_last),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .out_word_o (out_word),
      .out_meta_o (out_meta),
      .out_first_o(out_first),
      .out_last_o (out_last)
  );

  // --------------------------------------------------------------------------
  // Vectors
  // --------------------------------------------------------------------------

  int unsigned num_transforms;
  bit          xf_long        [MaxTransforms];
  int unsigned xf_cut         [MaxTransforms];
  int          xf_pause       [MaxTransforms];
  int unsigned xf_offset      [MaxTransforms];
  int          in_re          [           ];
  int          in_im          [           ];
  int          exp_re         [           ];
  int          exp_im         [           ];
  int unsigned ready_pct;
  int unsigned gap_pct;
  int          out_fd;
  string       dir;

  function automatic int unsigned points(int unsigned transform);
    return xf_long[transform] ? NfftLong : NfftShort;
  endfunction

  task automatic load_vectors();
    int fd;
    int code;
    int a;
    int b;
    int c;
    int unsigned total;
    fd = $fopen({dir, "/ifft_cfg.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/ifft_cfg.txt", dir);
    code = $fscanf(fd, "%d\n", num_transforms);
    if (num_transforms > MaxTransforms) $fatal(1, "too many transforms");
    total = 0;
    for (int t = 0; t < num_transforms; t++) begin
      code = $fscanf(fd, "%d %d %d\n", a, b, c);
      xf_long[t]   = (a != 0);
      xf_cut[t]    = b;
      xf_pause[t]  = c;
      xf_offset[t] = total;
      total += points(t) * Lanes;
    end
    $fclose(fd);
    in_re = new[total];
    in_im = new[total];
    exp_re = new[total];
    exp_im = new[total];
    fd = $fopen({dir, "/ifft_in.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open input vectors");
    for (int i = 0; i < total; i++) begin
      code = $fscanf(fd, "%d %d\n", in_re[i], in_im[i]);
    end
    $fclose(fd);
    fd = $fopen({dir, "/ifft_exp.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open expected vectors");
    for (int i = 0; i < total; i++) begin
      code = $fscanf(fd, "%d %d\n", exp_re[i], exp_im[i]);
    end
    $fclose(fd);
  endtask

  // --------------------------------------------------------------------------
  // Driver
  // --------------------------------------------------------------------------

  int unsigned drv_transform;
  int unsigned drv_beat;
  int unsigned drv_gap;
  bit          drv_active;

  always_comb begin
    in_valid = drv_active && (drv_gap == 0) && (drv_transform < num_transforms);
    in_long = (drv_transform < num_transforms) ? xf_long[drv_transform] : 1'b0;
    in_first = (drv_beat == 0);
    in_last = (drv_beat == points(drv_transform) / Samples - 1);
    in_meta = '0;
    in_meta.entry = entry_t'(drv_transform);
    in_meta.order = SeqW'(drv_transform);
    in_meta.root = RootCountW'(drv_transform >> 8);
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int pos = 0; pos < Samples; pos++) begin
        int unsigned index;
        index = xf_offset[drv_transform] + (drv_beat * Samples + pos) * Lanes + lane;
        if (in_valid) begin
          in_data[lane][pos].re = XfW'(in_re[index]);
          in_data[lane][pos].im = XfW'(in_im[index]);
        end else begin
          in_data[lane][pos] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      drv_transform <= 0;
      drv_beat      <= 0;
      drv_gap       <= 0;
    end else if (drv_active) begin
      if (drv_gap != 0) begin
        drv_gap <= drv_gap - 1;
      end else if (in_valid && in_ready) begin
        if (drv_beat + 1 == xf_cut[drv_transform]) begin
          drv_transform <= drv_transform + 1;
          drv_beat <= 0;
          // A negative pause leaves the gap to chance
          if (xf_pause[drv_transform] >= 0) begin
            drv_gap <= xf_pause[drv_transform];
          end else if ($urandom_range(0, 99) < gap_pct) begin
            drv_gap <= $urandom_range(1, 5);
          end
        end else begin
          drv_beat <= drv_beat + 1;
          // Gaps inside a transform stall the pipeline
          if ($urandom_range(0, 399) < gap_pct) begin
            drv_gap <= $urandom_range(1, 3);
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Monitor
  // --------------------------------------------------------------------------

  int unsigned                    mon_transform;
  int unsigned                    mon_beats;
  bit                             mon_seen       [NfftLong / Samples];
  longint unsigned                cycle = 0;
  longint unsigned                first_in_cycle;
  longint unsigned                last_out_cycle;
  longint unsigned                in_beats;
  longint unsigned                in_stalls;
  longint unsigned                in_last_cycle  [     MaxTransforms];
  longint unsigned                padded;
  longint unsigned                input_gaps;
  longint unsigned                latency_min    [                 2];
  longint unsigned                latency_max    [                 2];
  int unsigned                    errors;
  bit                             stall_q;
  logic            [PdpWordW-1:0] word_q;
  cplx18_t                        data_q         [             Lanes] [Samples];

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      out_ready <= ($urandom_range(0, 99) < ready_pct);
    end else begin
      out_ready <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog expired at cycle %0d", cycle);
    if (!rst_ni) begin
      in_beats   <= 0;
      in_stalls  <= 0;
      padded     <= 0;
      input_gaps <= 0;
      for (int size = 0; size < 2; size++) begin
        latency_min[size] <= '1;
        latency_max[size] <= 0;
      end
      errors        <= 0;
      mon_transform <= 0;
      mon_beats     <= 0;
      stall_q       <= 1'b0;
      for (int w = 0; w < NfftLong / Samples; w++) mon_seen[w] <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        if (in_beats == 0) first_in_cycle <= cycle;
        in_beats <= in_beats + 1;
        if (drv_beat + 1 == xf_cut[drv_transform]) in_last_cycle[drv_transform] <= cycle;
      end
      if (dut.pad && !dut.fill_q) padded <= padded + 1;
      if (dut.room && dut.open_q && !in_valid) input_gaps <= input_gaps + 1;
      if (in_valid && !in_ready && !dut.size_block && !dut.fill_q && !(dut.open_q && in_first)) begin
        in_stalls <= in_stalls + 1;
      end
      stall_q <= out_valid && !out_ready;
      word_q  <= out_word;
      data_q  <= out_data;
      if (stall_q) begin
        if (!out_valid || out_word != word_q || out_data != data_q) begin
          $fatal(1, "output changed while stalled");
        end
      end
      if (out_valid && out_ready) begin
        int unsigned t;
        int unsigned beats;
        t = mon_transform;
        beats = points(t) / Samples;
        if (t >= num_transforms) $fatal(1, "output beyond the last transform");
        if (out_meta.entry != entry_t'(t) || out_meta.order != SeqW'(t))
          $fatal(
              1,
              "meta entry %0d order %0d, expected transform %0d",
              out_meta.entry,
              out_meta.order,
              t
          );
        if (out_first != (mon_beats == 0)) $fatal(1, "first flag wrong in transform %0d", t);
        if (out_last != (mon_beats + 1 == beats)) $fatal(1, "last flag wrong in transform %0d", t);
        if (32'(out_word) >= beats) $fatal(1, "word %0d out of range", out_word);
        if (mon_seen[out_word]) $fatal(1, "word %0d repeated in transform %0d", out_word, t);
        mon_seen[out_word] <= 1'b1;
        for (int lane = 0; lane < Lanes; lane++) begin
          for (int pos = 0; pos < Samples; pos++) begin
            int unsigned bin;
            int unsigned index;
            bin   = 32'(out_word) * Samples + pos;
            index = xf_offset[t] + bin * Lanes + lane;
            $fwrite(out_fd, "%0d %0d %0d %0d %0d\n", t, lane, bin, int'(out_data[lane][pos].re),
                    int'(out_data[lane][pos].im));
            if (int'(out_data[lane][pos].re) != exp_re[index] ||
              int'(out_data[lane][pos].im) != exp_im[index]) begin
              $display(
                  "MISMATCH transform %0d lane %0d bin %0d: got (%0d, %0d) expected (%0d, %0d)", t,
                  lane, bin, int'(out_data[lane][pos].re), int'(out_data[lane][pos].im),
                  exp_re[index], exp_im[index]);
              errors <= errors + 1;
              if (errors > 20) $fatal(1, "too many mismatches");
            end
          end
        end
        if (mon_beats + 1 == beats) begin
          longint unsigned latency;
          latency = cycle - in_last_cycle[t];
          if (latency < latency_min[xf_long[t]]) latency_min[xf_long[t]] <= latency;
          if (latency > latency_max[xf_long[t]]) latency_max[xf_long[t]] <= latency;
          mon_transform <= mon_transform + 1;
          mon_beats <= 0;
          for (int w = 0; w < NfftLong / Samples; w++) mon_seen[w] <= 1'b0;
          last_out_cycle <= cycle;
        end else begin
          mon_beats <= mon_beats + 1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("vectors=%s", dir)) dir = ".";
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 20;
    load_vectors();
    out_fd = $fopen({dir, $sformatf("/ifft_out_%0d_%0d.txt", Lanes, ready_pct)}, "w");
    drv_active = 0;
    repeat (5) @(posedge clk_i);
    rst_ni = 1'b1;
    repeat (3) @(posedge clk_i);
    drv_active = 1;
    wait (mon_transform == num_transforms);
    repeat (5) @(posedge clk_i);
    $fclose(out_fd);
    if (busy) $fatal(1, "busy after the last transform");
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    if (ready_pct == 100 && in_stalls != 0) begin
      $fatal(1, "%0d input stall cycles at full output rate", in_stalls);
    end
    $display("transforms %0d, input beats %0d, cycles first input to last output %0d, stalls %0d",
             num_transforms, in_beats, last_out_cycle - first_in_cycle, in_stalls);
    $display("padded transforms %0d, input gap cycles %0d", padded, input_gaps);
    for (int size = 0; size < 2; size++) begin
      if (latency_max[size] != 0) begin
        $display("latency N=%0d last input to last output min %0d max %0d",
                 size ? NfftLong : NfftShort, latency_min[size], latency_max[size]);
      end
    end
    $display("PASS tb_lnt_ifft lanes=%0d ready=%0d%%", Lanes, ready_pct);
    $finish;
  end

endmodule
