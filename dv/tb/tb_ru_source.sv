// ============================================================================
// tb_ru_source.sv : radio-unit AXI4-Stream source from a beat file
// ============================================================================

module tb_ru_source #(
    parameter int unsigned MaxKeys = 4096
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    output logic         tvalid_o,
    input  logic         tready_i,
    output logic [127:0] tdata_o,
    output logic [ 23:0] tuser_o,
    output logic         tlast_o
);

  longint unsigned cycle;

  // advanced by the testbench when it asserts reset
  int unsigned reset_epoch = 0;
  bit release_key[MaxKeys];
  bit mark_reached[MaxKeys];
  longint unsigned last_beat_cycle[$];
  longint unsigned first_beat_cycle[$];
  longint unsigned first_offer_cycle[$];
  longint unsigned packet_stall[$];
  longint unsigned packet_beats[$];
  int packet_context[$];
  longint unsigned stall_total;
  bit finished;
  int unsigned beats_sent;

  string beat_file;

  // set by the testbench once the vectors exist
  bit start = 0;
  string dir;

  always @(posedge clk_i) cycle <= cycle + 1;

  // Sample before the edge and drive after it, so that no DUT clock, gated or
  // not, can see a testbench change in the cycle it was made.
  clocking cb @(posedge clk_i);
    default input #1step;
    input tready_i;
  endclocking

  task automatic step();
    @(cb);
    #100ps;
  endtask

  // ==========================================================================
  // Beat player
  // ==========================================================================

  initial begin
    int fd;
    string line;
    string op;
    int gap;
    int last;
    int key;
    int my_epoch;
    int idle_asked;
    int idle_seen;
    int idle_waited;
    bit skipping;
    bit in_packet;
    longint unsigned stall;
    longint unsigned beats;
    logic [23:0] tuser;
    logic [127:0] tdata;

    cycle = 0;
    finished = 0;
    beats_sent = 0;
    stall = 0;
    beats = 0;
    in_packet = 0;
    stall_total = 0;
    tvalid_o = 1'b0;
    tdata_o = '0;
    tuser_o = '0;
    tlast_o = 1'b0;
    foreach (release_key[k]) release_key[k] = 0;
    foreach (mark_reached[k]) mark_reached[k] = 0;

    wait (start);
    step();
    beat_file = {dir, "/beats.txt"};
    fd = $fopen(beat_file, "r");
    if (fd == 0) $fatal(1, "cannot open %s", beat_file);

    my_epoch = reset_epoch;
    skipping = 0;
    while (!$feof(
        fd
    )) begin
      if ($fgets(line, fd) == 0) break;
      if ($sscanf(line, "%s", op) != 1) continue;

      // reset drops the current packet and resumes at the next section
      if (reset_epoch != my_epoch) begin
        tvalid_o = 1'b0;
        my_epoch = reset_epoch;
        skipping = 1;
        last_beat_cycle.delete();
        first_beat_cycle.delete();
        first_offer_cycle.delete();
        packet_stall.delete();
        packet_beats.delete();
        packet_context.delete();
        in_packet = 0;
        stall = 0;
        beats = 0;
      end
      if (skipping) begin
        if (op == "S") skipping = 0;
        continue;
      end

      case (op)
        "B": begin
          void'($sscanf(line, "B %d %h %d %h", gap, tuser, last, tdata));
          if (gap > 0) begin
            tvalid_o = 1'b0;
            repeat (gap) step();
          end
          // the first edge that sees the first beat of a packet
          if (!in_packet) first_offer_cycle.push_back(cycle + 1);
          tvalid_o = 1'b1;
          tdata_o = tdata;
          tuser_o = tuser;
          tlast_o = last[0];
          forever begin
            step();
            if (reset_epoch != my_epoch) break;
            if (rst_ni && cb.tready_i) break;
            stall++;
            stall_total++;
          end
          if (reset_epoch == my_epoch) begin
            beats_sent++;
            beats++;
            if (!in_packet) first_beat_cycle.push_back(cycle);
            in_packet = (last == 0);
            if (last != 0) begin
              last_beat_cycle.push_back(cycle);
              packet_stall.push_back(stall);
              packet_beats.push_back(beats);
              packet_context.push_back(int'(tuser[23:22]));
              stall = 0;
              beats = 0;
            end
          end
          tvalid_o = 1'b0;
        end
        "G": begin
          void'($sscanf(line, "G %d", gap));
          tvalid_o = 1'b0;
          repeat (gap) step();
        end
        // TVALID low until TREADY was high in that many cycles, or for at most gap cycles
        "I": begin
          void'($sscanf(line, "I %d %d", idle_asked, gap));
          tvalid_o = 1'b0;
          idle_seen = 0;
          idle_waited = 0;
          while (idle_seen < idle_asked && idle_waited < gap && reset_epoch == my_epoch) begin
            step();
            idle_waited++;
            if (rst_ni && cb.tready_i) idle_seen++;
          end
          $display("SOURCE gap of %0d cycles with TREADY high in %0d, %0d asked", idle_waited,
                   idle_seen, idle_asked);
        end
        "H": begin
          void'($sscanf(line, "H %d", key));
          tvalid_o = 1'b0;
          while (!release_key[key] && reset_epoch == my_epoch) step();
        end
        "M": begin
          void'($sscanf(line, "M %d", key));
          mark_reached[key] = 1;
        end
        "S": begin
          tvalid_o = 1'b0;
          while (reset_epoch == my_epoch) step();
          my_epoch = reset_epoch;
          last_beat_cycle.delete();
          first_beat_cycle.delete();
          first_offer_cycle.delete();
          packet_stall.delete();
          packet_beats.delete();
          packet_context.delete();
          in_packet = 0;
          stall = 0;
          beats = 0;
        end
        "X": begin
          tvalid_o = 1'b0;
          finished = 1;
        end
        default: $fatal(1, "bad beat line: %s", line);
      endcase
    end
    $fclose(fd);
  end

endmodule
