// ============================================================================
// lnt_zc.sv : Zadoff-Chu frequency-domain root generator
// ============================================================================

`include "lnt_assert.svh"

module lnt_zc (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               clear_i,
    input  logic                                               root_valid_i,
    output logic                                               root_ready_o,
    input  logic                    [lnt_prach_pkg::RootW-1:0] root_i,
    input  logic                                               long_i,
    output logic                                               prepared_o,
    input  logic                                               step_i,
    input  logic                                               restart_i,
    input  logic                                               take_i,
    input  logic                                               drop_i,
    output logic                                               du_valid_o,
    input  logic                                               du_ready_i,
    output lnt_prach_pkg::root_du_t                            du_o,
    input  logic                                               sample_en_i,
    output lnt_prach_pkg::cplx16_t  [lnt_zc_pkg::GenLanes-1:0] sample_o
);

  import lnt_zc_pkg::*;

  localparam residue_t LengthShort = residue_t'(lnt_prach_pkg::LraShort);
  localparam residue_t LengthLong = residue_t'(lnt_prach_pkg::LraLong);
  localparam int unsigned CountW = $clog2(SetupSteps);
  localparam logic [lnt_prach_pkg::RootW-1:0] RootLimitShort =
      lnt_prach_pkg::RootW'(lnt_prach_pkg::LraShort);
  localparam logic [lnt_prach_pkg::RootW-1:0] RootLimitLong =
      lnt_prach_pkg::RootW'(lnt_prach_pkg::LraLong);

  // Preparation of the next root
  zc_state_e                                          state_d;
  zc_state_e                                          state_q;
  residue_t                                           root_q;
  residue_t                                           length_q;
  residue_t                                           root2_q;
  residue_t                                           root3_q;
  residue_t                                           root4_q;
  residue_t                                           product_q;
  residue_t                                           base_q;
  residue_t                                           inverse_q;
  residue_t                                           candidate      [         4];
  logic                    [                     3:0] hit;
  residue_t                                           found;
  residue_t                                           walk_phase_q;
  residue_t                                           walk_delta_q;
  residue_t                                           double_q;
  logic                    [              CountW-1:0] count_q;
  residue_t                                           phases_q       [SetupSteps];
  residue_t                                           ready_phase_q  [  GenLanes];
  residue_t                                           ready_delta_q  [  GenLanes];
  residue_t                                           ready_step_q;
  residue_t                                           ready_length_q;
  logic                                               du_load;
  logic                                               du_pending_q;
  lnt_prach_pkg::root_du_t                            du_q;

  logic                    [lnt_prach_pkg::RootW-1:0] root_limit;

  // Running sequence
  residue_t                                           run_phase_q    [  GenLanes];
  residue_t                                           run_delta_q    [  GenLanes];
  residue_t                                           run_step_q;
  residue_t                                           run_length_q;
  residue_t                                           phase_q        [  GenLanes];
  residue_t                                           delta_q        [  GenLanes];
  residue_t                                           fold_q         [  GenLanes];
  logic                    [            GenLanes-1:0] negate_q;
  logic                                               fold_long_q;
  lnt_prach_pkg::cplx16_t  [            GenLanes-1:0] sample_q;

  // --------------------------------------------------------------------------
  // Modular inverse by search
  // --------------------------------------------------------------------------

  // Four candidates per cycle: u*(base+j) for j = 1..4
  always_comb begin
    found = '0;
    for (int j = 0; j < 4; j++) begin
      candidate[j] = mod_add(product_q, (j == 0) ?
                             root_q : (j == 1) ? root2_q : (j == 2) ? root3_q : root4_q, length_q);
      hit[j] = (candidate[j] == residue_t'(1));
    end
    for (int j = 3; j >= 0; j--) begin
      if (hit[j]) begin
        found = base_q + residue_t'(j + 1);
      end
    end
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ZC_IDLE:   if (root_valid_i) state_d = ZC_PREP;
      ZC_PREP:   state_d = ZC_SEARCH;
      ZC_SEARCH: if (hit != '0) state_d = ZC_SETUP;
      ZC_SETUP:  if (count_q == CountW'(SetupSteps - 1)) state_d = ZC_FINAL;
      ZC_FINAL:  state_d = ZC_READY;
      ZC_READY:  if ((take_i && step_i && restart_i) || drop_i) state_d = ZC_IDLE;
      default:   state_d = ZC_IDLE;
    endcase
    if (clear_i) begin
      state_d = ZC_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ZC_IDLE;
      count_q <= '0;
    end else begin
      state_q <= state_d;
      count_q <= (state_q == ZC_SETUP) ? count_q + CountW'(1) : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Root setup
  // --------------------------------------------------------------------------

  // The phase of sample k is (v*k*k + k)/2 mod L. Eight single steps give
  // the phases of samples 0..7, from which the four-sample recurrence starts.
  always_ff @(posedge clk_i) begin
    unique case (state_q)
      ZC_IDLE: begin
        if (root_valid_i) begin
          root_q   <= residue_t'(root_i);
          length_q <= long_i ? LengthLong : LengthShort;
        end
      end
      ZC_PREP: begin
        root2_q <= mod_add(root_q, root_q, length_q);
        root3_q <= mod_add(mod_add(root_q, root_q, length_q), root_q, length_q);
        root4_q <= mod_add(
            mod_add(root_q, root_q, length_q), mod_add(root_q, root_q, length_q), length_q
        );
        product_q <= '0;
        base_q <= '0;
      end
      ZC_SEARCH: begin
        product_q <= mod_add(product_q, root4_q, length_q);
        base_q    <= base_q + residue_t'(4);
        inverse_q <= found;
        if (hit != '0) begin
          walk_phase_q <= '0;
          walk_delta_q <= mod_half(
              (found == length_q - residue_t'(1)) ? '0 : found + residue_t'(1), length_q
          );
          double_q <= found;
        end
      end
      ZC_SETUP: begin
        phases_q[count_q] <= walk_phase_q;
        walk_phase_q      <= mod_add(walk_phase_q, walk_delta_q, length_q);
        walk_delta_q      <= mod_add(walk_delta_q, inverse_q, length_q);
        if (count_q < CountW'(4)) begin
          double_q <= mod_add(double_q, double_q, length_q);
        end
      end
      ZC_FINAL: begin
        for (int lane = 0; lane < GenLanes; lane++) begin
          ready_phase_q[lane] <= phases_q[lane];
          ready_delta_q[lane] <= mod_sub(phases_q[lane+GenLanes], phases_q[lane], length_q);
        end
        ready_step_q   <= double_q;
        ready_length_q <= length_q;
      end
      default: ;
    endcase
  end

  // --------------------------------------------------------------------------
  // Shift distance
  // --------------------------------------------------------------------------

  // The inverse is known from the first setup step on, so the shift plan of
  // the restricted sets runs beside the rest of the setup
  assign du_load = (state_q == ZC_SETUP) && (count_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      du_pending_q <= 1'b0;
    end else if (clear_i) begin
      du_pending_q <= 1'b0;
    end else if (du_load) begin
      du_pending_q <= 1'b1;
    end else if (du_ready_i) begin
      du_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (du_load) begin
      if (inverse_q > (length_q >> 1)) begin
        du_q.du       <= lnt_prach_pkg::DuW'(length_q - inverse_q);
        du_q.negative <= 1'b1;
      end else begin
        du_q.du       <= lnt_prach_pkg::DuW'(inverse_q);
        du_q.negative <= 1'b0;
      end
    end
  end

  assign du_valid_o = du_pending_q;
  assign du_o = du_q;

  assign root_ready_o = (state_q == ZC_IDLE);
  assign root_limit = long_i ? RootLimitLong : RootLimitShort;
  assign prepared_o = (state_q == ZC_READY);

  // --------------------------------------------------------------------------
  // Sample recurrence
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_step_q   <= '0;
      run_length_q <= LengthShort;
    end else if (step_i && restart_i && take_i) begin
      run_step_q   <= ready_step_q;
      run_length_q <= ready_length_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i && restart_i && take_i) begin
      run_phase_q <= ready_phase_q;
      run_delta_q <= ready_delta_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      for (int lane = 0; lane < GenLanes; lane++) begin
        if (restart_i && take_i) begin
          phase_q[lane] <= ready_phase_q[lane];
          delta_q[lane] <= ready_delta_q[lane];
        end else if (restart_i) begin
          phase_q[lane] <= run_phase_q[lane];
          delta_q[lane] <= run_delta_q[lane];
        end else begin
          phase_q[lane] <= mod_add(phase_q[lane], delta_q[lane], run_length_q);
          delta_q[lane] <= mod_add(delta_q[lane], run_step_q, run_length_q);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Phase to sample
  // --------------------------------------------------------------------------

  // Phases above L/2 use the mirrored entry with the sine negated
  always_ff @(posedge clk_i) begin
    if (step_i) begin
      fold_long_q <= (run_length_q == LengthLong);
      for (int lane = 0; lane < GenLanes; lane++) begin
        negate_q[lane] <= (phase_q[lane] > (run_length_q >> 1));
        fold_q[lane]   <= (phase_q[lane] > (run_length_q >> 1)) ? run_length_q - phase_q[lane] :
            phase_q[lane];
      end
    end
  end

  for (genvar lane = 0; lane < GenLanes; lane++) begin : gen_table
    logic signed [15:0] table_cos;
    logic signed [15:0] table_sin;

    lnt_zc_table u_table (
        .long_i (fold_long_q),
        .phase_i(fold_q[lane]),
        .cos_o  (table_cos),
        .sin_o  (table_sin)
    );

    // The sample is a multiplier operand in the correlator, so it only moves
    // for a beat that is issued there
    always_ff @(posedge clk_i) begin
      if (step_i && sample_en_i) begin
        sample_q[lane].re <= table_cos;
        sample_q[lane].im <= negate_q[lane] ? -table_sin : table_sin;
      end
    end
  end

  assign sample_o = sample_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT(RootInRange_A, root_valid_i && root_ready_o |-> root_i != '0 && root_i < root_limit)
  `LNT_ASSERT(TakeWhenPrepared_A, step_i && restart_i && take_i |-> prepared_o)
  `LNT_ASSERT(SearchBounded_A, state_q == ZC_SEARCH |-> base_q < length_q)
  `LNT_ASSERT(DropWhenPrepared_A, drop_i |-> prepared_o)
  `LNT_ASSERT(DuTakenBeforeNext_A, du_load |-> !du_pending_q)
  `LNT_ASSERT(DuStable_A, du_valid_o && !du_ready_i && !clear_i |=> du_valid_o && $stable(du_o))

endmodule
