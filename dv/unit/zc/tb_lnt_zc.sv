// ============================================================================
// tb_lnt_zc.sv : Zadoff-Chu generator unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_lnt_zc;

  import lnt_prach_pkg::*;

  localparam int unsigned GenLanes = lnt_zc_pkg::GenLanes;
  localparam longint unsigned Watchdog = 5_000_000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #1 clk_i = !clk_i;

  logic                    root_valid;
  logic                    root_ready;
  logic     [   RootW-1:0] root;
  logic                    root_long;
  logic                    prepared;
  logic                    step;
  logic                    restart;
  logic                    take;
  cplx16_t  [GenLanes-1:0] sample;
  logic                    du_valid;
  logic                    du_ready;
  root_du_t                du;

  lnt_zc dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (1'b0),
      .root_valid_i(root_valid),
      .root_ready_o(root_ready),
      .root_i      (root),
      .long_i      (root_long),
      .prepared_o  (prepared),
      .step_i      (step),
      .restart_i   (restart),
      .take_i      (take),
      .drop_i      (1'b0),
      .du_valid_o  (du_valid),
      .du_ready_i  (du_ready),
      .du_o        (du),
      .sample_en_i (1'b1),
      .sample_o    (sample)
  );

  // --------------------------------------------------------------------------
  // Reference, section 7.6 formula
  // --------------------------------------------------------------------------

  function automatic int round_away(real value);
    if (value >= 0.0) return int'($floor(value + 0.5));
    return -int'($floor(-value + 0.5));
  endfunction

  function automatic int inverse(int u, int length);
    for (int v = 1; v < length; v++) begin
      if ((u * v) % length == 1) return v;
    end
    return 0;
  endfunction

  function automatic void reference(int u, int length, int v, int k, output int re, output int im);
    longint m;
    longint phi;
    real angle;
    m     = (longint'(v) * k) % length;
    phi   = (longint'(u) * ((m * (m + 1)) / 2)) % length;
    angle = 2.0 * 3.14159265358979323846 * real'(phi) / real'(length);
    re    = round_away(32767.0 * $cos(angle));
    im    = round_away(32767.0 * $sin(angle));
  endfunction

  // --------------------------------------------------------------------------
  // Root list
  // --------------------------------------------------------------------------

  int root_u  [$];
  int root_len[$];

  initial begin
    for (int u = 1; u < LraShort; u++) begin
      root_u.push_back(u);
      root_len.push_back(LraShort);
    end
    for (int u = 1; u < LraLong; u++) begin
      root_u.push_back(u);
      root_len.push_back(LraLong);
    end
  end

  // --------------------------------------------------------------------------
  // Checker
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic valid;
    int   u;
    int   length;
    int   v;
    int   beat;
  } tag_t;

  tag_t            presented;
  tag_t            tag_q     [3];
  longint unsigned cycle = 0;
  longint unsigned checked;
  int unsigned     errors;

  always_ff @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog expired");
    if (!rst_ni) begin
      checked <= 0;
      errors  <= 0;
      for (int i = 0; i < 3; i++) tag_q[i] <= '0;
    end else if (step) begin
      tag_q[0] <= presented;
      tag_q[1] <= tag_q[0];
      tag_q[2] <= tag_q[1];
    end
    if (rst_ni && tag_q[2].valid) begin
      for (int lane = 0; lane < GenLanes; lane++) begin
        int k;
        int re;
        int im;
        k = tag_q[2].beat * GenLanes + lane;
        if (k < tag_q[2].length) begin
          reference(tag_q[2].u, tag_q[2].length, tag_q[2].v, k, re, im);
          checked <= checked + 1;
          if (int'(sample[lane].re) != re || int'(sample[lane].im) != im) begin
            $display("MISMATCH u=%0d L=%0d k=%0d: got (%0d, %0d) expected (%0d, %0d)", tag_q[2].u,
                     tag_q[2].length, k, int'(sample[lane].re), int'(sample[lane].im), re, im);
            errors <= errors + 1;
            if (errors > 10) $fatal(1, "too many mismatches");
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Shift distance, expected from the model
  // --------------------------------------------------------------------------

  int          expected_du      [LraLong];
  int          expected_negative[LraLong];
  int          accepted_u       [      $];
  int          accepted_len     [      $];
  int unsigned du_checked;
  int unsigned du_wait;

  initial begin
    string path;
    int fd;
    int u;
    int value;
    int negative;
    for (int i = 0; i < LraLong; i++) expected_du[i] = -1;
    if (!$value$plusargs("distances=%s", path)) $fatal(1, "no +distances");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fscanf(
        fd, "%d %d %d", u, value, negative
    ) == 3) begin
      expected_du[u] = value;
      expected_negative[u] = negative;
    end
    $fclose(fd);
  end

  // Random ready, at most three cycles late so that the distance is taken
  // before the next root reaches its setup
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      du_ready <= 1'b0;
      du_wait  <= 0;
    end else begin
      du_wait  <= (du_valid && !du_ready) ? du_wait + 1 : 0;
      du_ready <= ($urandom_range(0, 2) == 0) || (du_wait >= 2);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      du_checked <= 0;
    end else begin
      if (root_valid && root_ready) begin
        accepted_u.push_back(int'(root));
        accepted_len.push_back(root_long ? LraLong : LraShort);
      end
      if (du_valid && du_ready) begin
        int u;
        int length;
        if (accepted_u.size() == 0) $fatal(1, "shift distance without a root");
        u = accepted_u.pop_front();
        length = accepted_len.pop_front();
        if (length == LraLong) begin
          if (int'(du.du) != expected_du[u] || int'(du.negative) != expected_negative[u]) begin
            $fatal(1, "root %0d: du %0d negative %0d, expected %0d and %0d", u, du.du, du.negative,
                   expected_du[u], expected_negative[u]);
          end
          du_checked <= du_checked + 1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  longint unsigned accept_cycle;
  longint unsigned worst_short;
  longint unsigned worst_long;

  // Root feed, one root ahead of the stream
  initial begin
    root_valid = 0;
    root = '0;
    root_long = 0;
    wait (rst_ni);
    foreach (root_u[i]) begin
      @(negedge clk_i);
      root_valid = 1;
      root = RootW'(root_u[i]);
      root_long = (root_len[i] == LraLong);
      while (!root_ready) @(negedge clk_i);
      accept_cycle = cycle;
      @(negedge clk_i);
      root_valid = 0;
      while (!prepared) @(negedge clk_i);
      if (root_long && cycle - accept_cycle > worst_long) worst_long = cycle - accept_cycle;
      if (!root_long && cycle - accept_cycle > worst_short) worst_short = cycle - accept_cycle;
    end
  end

  initial begin
    step = 0;
    restart = 0;
    take = 0;
    presented = '0;
    worst_short = 0;
    worst_long = 0;
    repeat (4) @(negedge clk_i);
    rst_ni = 1;
    foreach (root_u[i]) begin
      int beats;
      int v;
      beats = (root_len[i] + GenLanes - 1) / GenLanes;
      v = inverse(root_u[i], root_len[i]);
      @(negedge clk_i);
      while (!prepared) @(negedge clk_i);
      // Two passes for some roots, the second without a new root
      for (int pass = 0; pass < ((i % 5 == 0) ? 2 : 1); pass++) begin
        for (int beat = 0; beat < beats; beat++) begin
          // Random stalls
          while ($urandom_range(
              0, 9
          ) == 0) begin
            step = 0;
            presented.valid = 0;
            @(negedge clk_i);
          end
          step = 1;
          restart = (beat == 0);
          take = (beat == 0) && (pass == 0);
          presented = '{valid: 1'b1, u: root_u[i], length: root_len[i], v: v, beat: beat};
          @(negedge clk_i);
        end
        step = 0;
        restart = 0;
        take = 0;
        presented = '0;
      end
    end
    // Flush the checker pipeline
    step = 1;
    repeat (4) @(negedge clk_i);
    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("checked %0d samples of %0d roots, setup latency worst %0d cycles (139), %0d (839)",
             checked, root_u.size(), worst_short, worst_long);
    if (worst_short > 60 || worst_long > 250) $fatal(1, "root setup longer than one transform");
    if (du_checked != LraLong - 1) $fatal(1, "%0d shift distances checked", du_checked);
    $display("checked the shift distance of %0d roots of LRA 839", du_checked);
    $display("PASS tb_lnt_zc");
    $finish;
  end

endmodule
