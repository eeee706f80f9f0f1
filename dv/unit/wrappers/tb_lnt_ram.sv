// ============================================================================
// tb_lnt_ram.sv : RAM wrapper testbench against associative arrays
// ============================================================================

module tb_lnt_ram #(
    parameter int unsigned Cycles = 30_000
);

  localparam time ClockPeriod = 10ns;

  // Single-port shapes: macro rows, macro columns with padding, flops
  localparam int unsigned SpShapes = 4;
  localparam int unsigned SpDepth[SpShapes] = '{432, 300, 20, 256};
  localparam int unsigned SpWidth[SpShapes] = '{128, 200, 24, 16};

  // One-read one-write shapes: each register file macro, flops
  localparam int unsigned RfShapes = 5;
  localparam int unsigned RfDepth[RfShapes] = '{187, 32, 64, 30, 128};
  localparam int unsigned RfWidth[RfShapes] = '{60, 200, 100, 16, 32};

  logic clk = 1'b0;
  string test_name;
  int unsigned cycle;
  int unsigned sp_checks[SpShapes];
  int unsigned rf_checks[RfShapes];
  int unsigned rf_collisions[RfShapes];

  always #(ClockPeriod / 2) clk = ~clk;

  // Address draw biased towards the ends and the macro row boundaries
  function automatic int unsigned draw_address(int unsigned depth);
    int unsigned window_base;
    case ($urandom_range(
        3
    ))
      0: return $urandom_range(depth - 1);
      1: return $urandom_range(depth - 1 < 7 ? depth - 1 : 7);
      2: return depth - 1 - $urandom_range(depth - 1 < 7 ? depth - 1 : 7);
      default: begin
        window_base = (depth > 256) ? 252 : depth / 2;
        return window_base + $urandom_range(
            7 < depth - 1 - window_base ? 7 : depth - 1 - window_base
        );
      end
    endcase
  endfunction

  function automatic logic [255:0] draw_data();
    return {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endfunction

  // --------------------------------------------------------------------------
  // Single-port wrappers
  // --------------------------------------------------------------------------

  for (genvar shape = 0; shape < SpShapes; shape++) begin : gen_sp
    localparam int unsigned Depth = SpDepth[shape];
    localparam int unsigned Width = SpWidth[shape];
    localparam int unsigned AddrWidth = $clog2(Depth);

    logic enable;
    logic write_enable;
    logic [AddrWidth-1:0] address;
    logic [Width-1:0] write_data;
    logic [Width-1:0] read_data;
    logic [Width-1:0] model[logic [AddrWidth-1:0]];
    logic [Width-1:0] expected;
    bit expected_known;

    lnt_ram_sp #(
        .Depth(Depth),
        .Width(Width)
    ) u_dut (
        .clk_i  (clk),
        .en_i   (enable),
        .we_i   (write_enable),
        .addr_i (address),
        .wdata_i(write_data),
        .rdata_o(read_data)
    );

    initial begin
      enable         = 1'b0;
      write_enable   = 1'b0;
      address        = '0;
      write_data     = '0;
      expected_known = 1'b0;
      forever begin
        @(negedge clk);
        if (expected_known) begin
          if (read_data !== expected) begin
            $fatal(1, "sp %0dx%0d cycle %0d: read %h, expected %h", Depth, Width, cycle, read_data,
                   expected);
          end
          sp_checks[shape]++;
        end

        enable       = ($urandom_range(3) != 0);
        write_enable = ($urandom_range(2) == 0);
        address      = AddrWidth'(draw_address(Depth));
        write_data   = Width'(draw_data());

        @(posedge clk);
        if (enable && write_enable) begin
          model[address] = write_data;
        end else if (enable) begin
          expected_known = model.exists(address);
          if (expected_known) begin
            expected = model[address];
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // One-read one-write wrappers
  // --------------------------------------------------------------------------

  for (genvar shape = 0; shape < RfShapes; shape++) begin : gen_rf
    localparam int unsigned Depth = RfDepth[shape];
    localparam int unsigned Width = RfWidth[shape];
    localparam int unsigned AddrWidth = $clog2(Depth);

    logic write_enable;
    logic [AddrWidth-1:0] write_address;
    logic [Width-1:0] write_data;
    logic read_enable;
    logic [AddrWidth-1:0] read_address;
    logic [Width-1:0] read_data;
    logic [Width-1:0] model[logic [AddrWidth-1:0]];
    logic [Width-1:0] expected;
    bit expected_known;

    lnt_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_dut (
        .clk_i  (clk),
        .we_i   (write_enable),
        .waddr_i(write_address),
        .wdata_i(write_data),
        .re_i   (read_enable),
        .raddr_i(read_address),
        .rdata_o(read_data)
    );

    initial begin
      write_enable   = 1'b0;
      write_address  = '0;
      write_data     = '0;
      read_enable    = 1'b0;
      read_address   = '0;
      expected_known = 1'b0;
      forever begin
        @(negedge clk);
        if (expected_known) begin
          if (read_data !== expected) begin
            $fatal(1, "1r1w %0dx%0d cycle %0d: read %h, expected %h", Depth, Width, cycle,
                   read_data, expected);
          end
          rf_checks[shape]++;
        end

        write_enable  = ($urandom_range(1) == 0);
        write_address = AddrWidth'(draw_address(Depth));
        write_data    = Width'(draw_data());
        read_enable   = ($urandom_range(2) != 0);
        read_address  = ($urandom_range(4) == 0) ? write_address : AddrWidth'(draw_address(Depth));

        // Old data on a same-cycle collision
        @(posedge clk);
        if (read_enable) begin
          rf_collisions[shape] += (write_enable && read_address == write_address);
          expected_known = model.exists(read_address);
          if (expected_known) begin
            expected = model[read_address];
          end
        end
        if (write_enable) begin
          model[write_address] = write_data;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Run control
  // --------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test_name=%s", test_name)) begin
      test_name = "tb_lnt_ram";
    end
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
    end
    for (int shape = 0; shape < SpShapes; shape++) begin
      if (sp_checks[shape] < Cycles / 10) begin
        $fatal(1, "sp shape %0d: only %0d checked reads", shape, sp_checks[shape]);
      end
    end
    for (int shape = 0; shape < RfShapes; shape++) begin
      if (rf_checks[shape] < Cycles / 10 || rf_collisions[shape] < 100) begin
        $fatal(1, "1r1w shape %0d: only %0d checked reads, %0d collisions", shape,
               rf_checks[shape], rf_collisions[shape]);
      end
    end
    $display("PASS %s", test_name);
    $finish;
  end

  // Watchdog
  initial begin
    repeat (Cycles + 1000) @(posedge clk);
    $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

endmodule
