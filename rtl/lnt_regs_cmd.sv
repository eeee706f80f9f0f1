// ============================================================================
// lnt_regs_cmd.sv : context commands and push result
// ============================================================================

`include "lnt_assert.svh"

module lnt_regs_cmd
  import lnt_prach_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    // accepted writes
    input  logic                write_cmd_i,
    input  logic                push_bit_i,
    input  logic                abort_bit_i,
    input  logic                reset_bit_i,
    input  logic     [TagW-1:0] abort_tag_i,
    input  logic     [TagW-1:0] stage_tag_i,
    input  logic                resume_i,
    input  logic                reload_i,
    input  logic                resetting_i,
    // commands
    output ctx_cmd_t            ctx_cmd_o,
    output logic                resume_o,
    output logic                ring_reload_o,
    output logic                resetting_o,
    output logic                reset_access_o,
    // push result
    input  logic                push_done_i,
    input  logic     [     3:0] push_reason_i,
    output logic     [    15:0] result_o
);

  logic                reset_access;
  logic                abort_allowed;
  ctx_cmd_t            ctx_cmd_q;
  logic                resume_q;
  logic                ring_reload_q;
  logic     [TagW-1:0] push_tag_q;
  logic                result_accepted_q;
  logic     [     3:0] result_reason_q;
  logic     [TagW-1:0] result_tag_q;

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------

  // The reset pulse counts as resetting in the cycle before the queue side
  // shows it, so an abort set up in that cycle is already ignored
  assign resetting_o    = ctx_cmd_q.reset || resetting_i;
  assign reset_access   = write_cmd_i && reset_bit_i;
  assign abort_allowed  = !reset_bit_i && !resetting_o;
  assign reset_access_o = reset_access;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_cmd_q     <= '0;
      resume_q      <= 1'b0;
      ring_reload_q <= 1'b0;
      push_tag_q    <= '0;
    end else begin
      ctx_cmd_q.push      <= write_cmd_i && push_bit_i;
      ctx_cmd_q.abort_req <= write_cmd_i && abort_bit_i && abort_allowed;
      ctx_cmd_q.reset     <= reset_access;
      resume_q            <= resume_i;
      ring_reload_q       <= reload_i;
      if (write_cmd_i) begin
        ctx_cmd_q.abort_tag <= abort_tag_i;
      end
      if (write_cmd_i && push_bit_i) begin
        push_tag_q <= stage_tag_i;
      end
    end
  end

  assign ctx_cmd_o     = ctx_cmd_q;
  assign resume_o      = resume_q;
  assign ring_reload_o = ring_reload_q;

  // --------------------------------------------------------------------------
  // Push result
  // --------------------------------------------------------------------------

  // The context reset clears the result at the end of its access phase. A
  // push written together with it answers two cycles later, as any push.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_accepted_q <= 1'b0;
      result_reason_q   <= '0;
      result_tag_q      <= '0;
    end else if (reset_access) begin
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
  `LNT_ASSERT(PushResultInTime_A, ctx_cmd_o.push |-> ##[1:3] push_done_i)
  `LNT_ASSERT(NoAbortWithReset_A, ctx_cmd_o.abort_req |-> !ctx_cmd_o.reset)
  `LNT_ASSERT(NoResumeWithReset_A, resume_o |-> !ctx_cmd_o.reset && !$past(resetting_o))
  `LNT_ASSERT(ResetClearsResult_A, reset_access |=> push_done_i || result_o == '0)
  `LNT_COVER(PushWithReset_C, ctx_cmd_o.push && ctx_cmd_o.reset)
  `LNT_COVER(AbortWhileResetting_C, write_cmd_i && abort_bit_i && resetting_o)

endmodule
