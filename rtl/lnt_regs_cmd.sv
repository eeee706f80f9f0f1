// ============================================================================
// lnt_regs_cmd.sv : command pulses, root writes and push result
// ============================================================================

`include "lnt_assert.svh"

module lnt_regs_cmd
  import lnt_prach_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    // accepted writes
    input  logic             write_cmd_i,
    input  logic             write_root_i,
    input  logic [     15:0] strobed_i,
    input  logic [ TagW-1:0] stage_tag_i,
    input  logic [      5:0] root_index_i,
    input  logic             resume_i,
    input  logic             reload_i,
    // commands
    output logic             push_o,
    output logic             abort_o,
    output logic [ TagW-1:0] abort_tag_o,
    output logic             resume_o,
    output logic             ring_reload_o,
    output logic             root_we_o,
    output logic [      5:0] root_index_o,
    output logic [RootW-1:0] root_value_o,
    // push result
    input  logic             push_done_i,
    input  logic [      3:0] push_reason_i,
    output logic [     15:0] result_o
);

  logic             push_q;
  logic [ TagW-1:0] push_tag_q;
  logic             abort_q;
  logic [ TagW-1:0] abort_tag_q;
  logic             resume_q;
  logic             ring_reload_q;
  logic             root_we_q;
  logic [      5:0] root_index_q;
  logic [RootW-1:0] root_value_q;
  logic             result_accepted_q;
  logic [      3:0] result_reason_q;
  logic [ TagW-1:0] result_tag_q;

  // --------------------------------------------------------------------------
  // Commands and root writes
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q        <= 1'b0;
      push_tag_q    <= '0;
      abort_q       <= 1'b0;
      abort_tag_q   <= '0;
      resume_q      <= 1'b0;
      ring_reload_q <= 1'b0;
      root_we_q     <= 1'b0;
      root_index_q  <= '0;
      root_value_q  <= '0;
    end else begin
      push_q        <= write_cmd_i && strobed_i[0];
      abort_q       <= write_cmd_i && strobed_i[1];
      resume_q      <= resume_i;
      ring_reload_q <= reload_i;
      root_we_q     <= write_root_i;
      if (write_cmd_i && strobed_i[0]) begin
        push_tag_q <= stage_tag_i;
      end
      if (write_cmd_i) begin
        abort_tag_q <= strobed_i[15:8];
      end
      if (write_root_i) begin
        root_index_q <= root_index_i;
        root_value_q <= RootW'(strobed_i);
      end
    end
  end

  assign push_o        = push_q;
  assign abort_o       = abort_q;
  assign abort_tag_o   = abort_tag_q;
  assign resume_o      = resume_q;
  assign ring_reload_o = ring_reload_q;
  assign root_we_o     = root_we_q;
  assign root_index_o  = root_index_q;
  assign root_value_o  = root_value_q;

  // --------------------------------------------------------------------------
  // Push result
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_accepted_q <= 1'b0;
      result_reason_q   <= '0;
      result_tag_q      <= '0;
    end else if (push_done_i) begin
      result_accepted_q <= push_reason_i == '0;
      result_reason_q   <= push_reason_i;
      result_tag_q      <= push_tag_q;
    end
  end

  // A result returning in this cycle is read already
  always_comb begin
    if (push_done_i) begin
      result_o = {push_tag_q, push_reason_i, 3'd0, push_reason_i == '0};
    end else begin
      result_o = {result_tag_q, result_reason_q, 3'd0, result_accepted_q};
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT_INIT(ResultFits_A, TagW == 8)
  `LNT_ASSERT(PushResultInTime_A, push_o |-> ##[1:3] push_done_i)
  `LNT_ASSERT(RootValueLegal_A, root_we_o |-> root_value_o != '0 && 32'(root_value_o) < LraLong)

endmodule
