// ============================================================================
// lnt_shift_plan.sv : shift planner of the restricted sets
// ============================================================================

`include "lnt_assert.svh"

module lnt_shift_plan (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic                                                      start_i,
    input  lnt_prach_pkg::cs_set_e                                    cs_set_i,
    input  logic                      [      lnt_prach_pkg::LraW-1:0] ncs_i,
    input  logic                      [ lnt_prach_pkg::PreambleW-1:0] preambles_i,
    input  logic                      [lnt_prach_pkg::RootCountW-1:0] roots_i,
    input  lnt_prach_pkg::entry_t                                     entry_i,
    input  logic                                                      flush_i,
    input  logic                                                      du_valid_i,
    output logic                                                      du_ready_o,
    input  lnt_prach_pkg::root_du_t                                   du_i,
    output logic                                                      plan_valid_o,
    input  logic                                                      plan_ready_i,
    output lnt_prach_pkg::root_plan_t                                 plan_o,
    output logic                                                      item_valid_o,
    input  logic                                                      item_ready_i,
    output lnt_prach_pkg::plan_item_t                                 item_o,
    output logic                                                      busy_o
);

  import lnt_prach_pkg::*;
  import lnt_zc_pkg::*;

  localparam int unsigned ResidueW = lnt_prach_pkg::LraW;

  // Signed work width, holds 7 du and 2 L
  localparam int unsigned WorkW = 13;
  // Every quotient of the tables is below 32 for NCS of 15 and more
  localparam int unsigned QuotW = 5;
  localparam int unsigned TrialW = ResidueW + QuotW - 1;
  localparam int unsigned StepW = 3;
  localparam int unsigned BitW = 3;

  typedef logic signed [WorkW-1:0] work_t;
  typedef logic [QuotW-1:0] quot_t;

  localparam work_t Length = work_t'(LraLong);
  localparam work_t Length2 = work_t'(2 * LraLong);

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------

  // Occasion
  plan_state_e                  state_d;
  plan_state_e                  state_q;
  entry_t                       entry_q;
  logic                         type_b_q;
  work_t                        ncs_q;
  logic        [ PreambleW-1:0] preambles_q;
  logic        [RootCountW-1:0] roots_q;

  // Walk
  logic        [RootCountW-1:0] root_q;
  logic        [ PreambleW-1:0] base_q;
  logic        [ PreambleW-1:0] root_base_q;
  logic        [RootCountW-1:0] correlated_q;

  // Root and its multiples
  logic        [       DuW-1:0] du_q;
  logic                         negative_q;
  work_t                        du1_q;
  work_t                        du2_q;
  work_t                        du3_q;
  work_t                        du4_q;
  work_t                        du5_q;
  work_t                        du7_q;
  plan_case_e                   case_d;
  plan_case_e                   case_q;

  // Variables of the tables
  quot_t                        n_shift_q;
  quot_t                        nb_shift_q;
  quot_t                        nbb_shift_q;
  quot_t                        nbbb_shift_q;
  logic        [   2*QuotW-1:0] product_q;
  work_t                        d_start_q;
  work_t                        group_span_q;
  work_t                        nb_span_q;
  work_t                        db_start_q;
  work_t                        dbb_start_q;

  // Divider
  logic        [     StepW-1:0] step_q;
  logic        [     StepW-1:0] last_step;
  logic        [      BitW-1:0] bit_q;
  work_t                        load_dividend;
  work_t                        load_divisor;
  work_t                        dividend_q;
  logic        [  ResidueW-1:0] remainder_q;
  logic        [    TrialW-1:0] trial_q;
  quot_t                        quotient_q;
  work_t                        multiple;
  work_t                        first_term;
  work_t                        group_term;
  work_t                        nb_term;
  work_t                        nbb_room;
  work_t                        nbbb_room;

  // Plan of the root
  logic        [     ZoneW-1:0] zones_sum;
  logic        [   PreambleW:0] end_sum;
  logic        [     ZoneW-1:0] zones_q;
  logic        [     ZoneW-1:0] wide_q;
  logic                         last_q;
  logic                         by_preambles_q;

  // Zone starts
  logic        [     ZoneW-1:0] zone_q;
  logic        [     ZoneW-1:0] left_q;
  logic        [           1:0] phase_q;
  quot_t                        within_q;
  work_t                        start_q;
  work_t                        group_base_q;

  logic                         du_fire;
  logic                         plan_fire;
  logic                         item_fire;
  logic                         zone_last;

  // --------------------------------------------------------------------------
  // Occasion and walk
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q     <= '0;
      type_b_q    <= 1'b0;
      ncs_q       <= '0;
      preambles_q <= '0;
      roots_q     <= '0;
    end else if (start_i) begin
      entry_q     <= entry_i;
      type_b_q    <= (cs_set_i == CS_TYPE_B);
      ncs_q       <= work_t'(ncs_i);
      preambles_q <= preambles_i;
      roots_q     <= roots_i;
    end
  end

  assign du_fire   = du_valid_i && du_ready_o;
  assign plan_fire = plan_valid_o && plan_ready_i;
  assign item_fire = item_valid_o && item_ready_i;
  assign zone_last = (zone_q + ZoneW'(1) == zones_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q       <= '0;
      root_base_q  <= '0;
      correlated_q <= '0;
    end else if (start_i) begin
      base_q       <= '0;
      root_base_q  <= '0;
      correlated_q <= '0;
    end else if (plan_fire) begin
      root_base_q <= base_q;
      base_q      <= base_q + PreambleW'(zones_q);
      if (zones_q != '0) begin
        correlated_q <= correlated_q + RootCountW'(1);
      end
    end
  end

  // The next root of the list is planned once this one has left
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_q <= '0;
    end else if (start_i) begin
      root_q <= '0;
    end else if (state_q != PLAN_DU && state_d == PLAN_DU) begin
      root_q <= root_q + RootCountW'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  // Steps of the divider: n_shift, n_group, nb_shift, then nbb_shift (B3, B4)
  // and the nbbb_shift total (B3)
  always_comb begin
    unique case (case_q)
      CASE_B3: last_step = StepW'(4);
      CASE_B4: last_step = StepW'(3);
      default: last_step = StepW'(2);
    endcase
  end

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      PLAN_IDLE: begin
        if (start_i && cs_set_i != CS_UNRESTRICTED) state_d = PLAN_DU;
      end
      PLAN_DU: begin
        if (du_fire) state_d = PLAN_CASE;
      end
      PLAN_CASE: begin
        state_d = (case_d == CASE_NONE) ? PLAN_COUNT : PLAN_LOAD;
      end
      PLAN_LOAD: begin
        state_d = PLAN_DIVIDE;
      end
      PLAN_DIVIDE: begin
        if (bit_q == '0) state_d = PLAN_STORE;
      end
      PLAN_STORE: begin
        state_d = (step_q == last_step) ? PLAN_COUNT : PLAN_LOAD;
      end
      PLAN_COUNT: begin
        state_d = PLAN_GIVE;
      end
      PLAN_GIVE: begin
        if (plan_fire) begin
          if (zones_q != '0) begin
            state_d = PLAN_HEAD;
          end else begin
            state_d = last_q ? PLAN_FINISH : PLAN_DU;
          end
        end
      end
      PLAN_HEAD: begin
        if (item_fire) state_d = PLAN_STARTS;
      end
      PLAN_STARTS: begin
        if (item_fire && zone_last) state_d = last_q ? PLAN_FINISH : PLAN_DU;
      end
      PLAN_FINISH: begin
        if (item_fire) state_d = PLAN_IDLE;
      end
      default: state_d = PLAN_IDLE;
    endcase
    if (flush_i) begin
      state_d = PLAN_IDLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PLAN_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  assign du_ready_o = (state_q == PLAN_DU);
  assign busy_o     = (state_q != PLAN_IDLE);

  // --------------------------------------------------------------------------
  // Case selection
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (du_fire) begin
      du_q       <= du_i.du;
      negative_q <= du_i.negative;
      du1_q      <= work_t'(du_i.du);
      du2_q      <= work_t'(du_i.du) <<< 1;
      du3_q      <= (work_t'(du_i.du) <<< 1) + work_t'(du_i.du);
      du4_q      <= work_t'(du_i.du) <<< 2;
      du5_q      <= (work_t'(du_i.du) <<< 2) + work_t'(du_i.du);
      du7_q      <= (work_t'(du_i.du) <<< 3) - work_t'(du_i.du);
    end
  end

  always_comb begin
    case_d = CASE_NONE;
    if (!type_b_q) begin
      if (ncs_q <= du1_q && du3_q < Length) begin
        case_d = CASE_A1;
      end else if (du3_q >= Length && du2_q + ncs_q <= Length) begin
        case_d = CASE_A2;
      end
    end else begin
      if (ncs_q <= du1_q && du5_q < Length) begin
        case_d = CASE_B1;
      end else if (du5_q >= Length && du4_q + ncs_q <= Length) begin
        case_d = CASE_B2;
      end else if (du4_q >= Length + ncs_q && du7_q < Length2) begin
        case_d = CASE_B3;
      end else if (du7_q >= Length2 && du3_q + ncs_q <= Length) begin
        case_d = CASE_B4;
      end else if (du3_q >= Length + ncs_q && du5_q < Length2) begin
        case_d = CASE_B5;
      end else if (du5_q >= Length2 && du2_q + ncs_q <= Length) begin
        case_d = CASE_B6;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      case_q <= CASE_NONE;
    end else if (state_q == PLAN_CASE) begin
      case_q <= case_d;
    end
  end

  // --------------------------------------------------------------------------
  // Dividends
  // --------------------------------------------------------------------------

  // Terms of the tables that do not depend on a quotient
  always_comb begin
    unique case (case_q)
      CASE_A1, CASE_B1: first_term = du1_q;
      CASE_A2, CASE_B6: first_term = Length - du2_q;
      CASE_B2:          first_term = Length - du4_q;
      CASE_B3:          first_term = du4_q - Length;
      CASE_B4:          first_term = Length - du3_q;
      CASE_B5:          first_term = du3_q - Length;
      default:          first_term = '0;
    endcase
    unique case (case_q)
      CASE_A1, CASE_B1: group_term = Length;
      CASE_B6:          group_term = Length - du1_q;
      default:          group_term = du1_q;
    endcase
    unique case (case_q)
      CASE_A1, CASE_B5: nb_term = Length - du2_q;
      CASE_B1:          nb_term = Length - du4_q;
      CASE_B3:          nb_term = Length - du3_q;
      CASE_B4:          nb_term = du4_q - Length;
      CASE_B6:          nb_term = du3_q - Length;
      default:          nb_term = du1_q;
    endcase
  end

  // du - n_group d_start is the remainder of the n_group step
  always_comb begin
    work_t spare;
    spare = du1_q - group_span_q;
    if (case_q == CASE_B3) begin
      nbbb_room = du4_q - Length - nb_span_q;
    end else begin
      nbbb_room = Length - du3_q - nb_span_q;
    end
    nbb_room = (spare < nbbb_room) ? spare : nbbb_room;
    unique case (step_q)
      StepW'(0): load_dividend = first_term;
      StepW'(1): load_dividend = group_term;
      StepW'(2): load_dividend = nb_term - group_span_q;
      StepW'(3): load_dividend = nbb_room;
      default:   load_dividend = (nb_shift_q == '0) ? spare : nbbb_room;
    endcase
    load_divisor = (step_q == StepW'(1)) ? d_start_q : ncs_q;
  end

  // --------------------------------------------------------------------------
  // Restoring divider
  // --------------------------------------------------------------------------

  // A negative dividend only occurs where the tables take max(x // NCS, 0),
  // so it is loaded as zero
  always_ff @(posedge clk_i) begin
    unique case (state_q)
      PLAN_LOAD: begin
        dividend_q  <= (load_dividend < 0) ? '0 : load_dividend;
        remainder_q <= (load_dividend < 0) ? '0 : ResidueW'(load_dividend);
        trial_q     <= TrialW'(load_divisor) << (QuotW - 1);
        quotient_q  <= '0;
      end
      PLAN_DIVIDE: begin
        if (TrialW'(remainder_q) >= trial_q) begin
          remainder_q <= remainder_q - ResidueW'(trial_q);
          quotient_q  <= {quotient_q[QuotW-2:0], 1'b1};
        end else begin
          quotient_q <= {quotient_q[QuotW-2:0], 1'b0};
        end
        trial_q <= trial_q >> 1;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bit_q <= '0;
    end else if (state_q == PLAN_LOAD) begin
      bit_q <= BitW'(QuotW - 1);
    end else if (state_q == PLAN_DIVIDE) begin
      bit_q <= bit_q - BitW'(1);
    end
  end

  // Quotient times divisor
  assign multiple = dividend_q - work_t'(remainder_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else if (state_q == PLAN_CASE) begin
      step_q <= '0;
    end else if (state_q == PLAN_STORE) begin
      step_q <= step_q + StepW'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == PLAN_CASE) begin
      n_shift_q    <= '0;
      nb_shift_q   <= '0;
      nbb_shift_q  <= '0;
      nbbb_shift_q <= '0;
      product_q    <= '0;
      d_start_q    <= '0;
      group_span_q <= '0;
      nb_span_q    <= '0;
      db_start_q   <= '0;
      dbb_start_q  <= '0;
    end else if (state_q == PLAN_STORE) begin
      unique case (step_q)
        StepW'(0): begin
          n_shift_q <= quotient_q;
          unique case (case_q)
            CASE_A1: d_start_q <= du2_q + multiple;
            CASE_B1: d_start_q <= du4_q + multiple;
            CASE_B6: d_start_q <= (dividend_q <<< 1) + multiple;
            default: d_start_q <= dividend_q + multiple;
          endcase
        end
        StepW'(1): begin
          group_span_q <= multiple;
          product_q    <= n_shift_q * quotient_q;
        end
        StepW'(2): begin
          nb_span_q <= multiple;
          if ((case_q == CASE_A2 || case_q == CASE_B2) && quotient_q > n_shift_q) begin
            nb_shift_q <= n_shift_q;
          end else begin
            nb_shift_q <= quotient_q;
          end
        end
        StepW'(3): begin
          nbb_shift_q <= quotient_q;
          if (case_q == CASE_B3) begin
            db_start_q <= Length - du3_q + group_span_q + nb_span_q;
          end else begin
            db_start_q <= du1_q + group_span_q + nb_span_q;
          end
          dbb_start_q <= Length - du2_q + group_span_q + multiple;
        end
        default: begin
          nbbb_shift_q <= quotient_q - nbb_shift_q;
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Zone count and walk end
  // --------------------------------------------------------------------------

  assign zones_sum = ZoneW'(product_q) + ZoneW'(nb_shift_q) + ZoneW'(nbb_shift_q) +
      ZoneW'(nbbb_shift_q);
  assign end_sum = (PreambleW + 1)'(base_q) + (PreambleW + 1)'(zones_sum);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zones_q        <= '0;
      wide_q         <= '0;
      last_q         <= 1'b0;
      by_preambles_q <= 1'b0;
    end else if (state_q == PLAN_COUNT) begin
      zones_q <= zones_sum;
      wide_q <= ZoneW'(product_q) + ZoneW'(nb_shift_q);
      by_preambles_q <= (end_sum >= (PreambleW + 1)'(preambles_q));
      last_q <= (end_sum >= (PreambleW + 1)'(preambles_q)) || (root_q + RootCountW'(1) == roots_q);
    end
  end

  assign plan_valid_o = (state_q == PLAN_GIVE);
  assign plan_o.zones = zones_q;
  assign plan_o.last  = last_q;

  // --------------------------------------------------------------------------
  // Zone starts
  // --------------------------------------------------------------------------

  // Phase 0 walks the groups of n_shift zones, phase 1 the nbb_shift zones
  // from db_start and phase 2 the nbbb_shift zones from dbb_start. Empty
  // phases are passed over when the previous one ends.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zone_q       <= '0;
      within_q     <= '0;
      group_base_q <= '0;
      phase_q      <= 2'd0;
      left_q       <= '0;
      start_q      <= '0;
    end else if (state_q == PLAN_HEAD) begin
      zone_q       <= '0;
      within_q     <= '0;
      group_base_q <= '0;
      if (wide_q != '0) begin
        phase_q <= 2'd0;
        left_q  <= wide_q;
        start_q <= '0;
      end else if (nbb_shift_q != '0) begin
        phase_q <= 2'd1;
        left_q  <= ZoneW'(nbb_shift_q);
        start_q <= db_start_q;
      end else begin
        phase_q <= 2'd2;
        left_q  <= ZoneW'(nbbb_shift_q);
        start_q <= dbb_start_q;
      end
    end else if (state_q == PLAN_STARTS && item_fire) begin
      zone_q <= zone_q + ZoneW'(1);
      if (left_q == ZoneW'(1)) begin
        if (phase_q == 2'd0 && nbb_shift_q != '0) begin
          phase_q <= 2'd1;
          left_q  <= ZoneW'(nbb_shift_q);
          start_q <= db_start_q;
        end else begin
          phase_q <= 2'd2;
          left_q  <= ZoneW'(nbbb_shift_q);
          start_q <= dbb_start_q;
        end
      end else begin
        left_q <= left_q - ZoneW'(1);
        if (phase_q == 2'd0 && within_q + QuotW'(1) == n_shift_q) begin
          within_q     <= '0;
          group_base_q <= group_base_q + d_start_q;
          start_q      <= group_base_q + d_start_q;
        end else begin
          within_q <= within_q + QuotW'(1);
          start_q  <= start_q + ncs_q;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Plan items
  // --------------------------------------------------------------------------

  assign item_valid_o = (state_q == PLAN_HEAD) || (state_q == PLAN_STARTS) ||
      (state_q == PLAN_FINISH);

  always_comb begin
    item_o       = '0;
    item_o.entry = entry_q;
    unique case (state_q)
      PLAN_HEAD: begin
        item_o.kind     = PLAN_ROOT;
        item_o.root     = root_q;
        item_o.base     = root_base_q;
        item_o.zones    = zones_q;
        item_o.du       = du_q;
        item_o.negative = negative_q;
      end
      PLAN_STARTS: begin
        item_o.kind  = PLAN_ZONE;
        item_o.start = ResidueW'(start_q);
      end
      PLAN_FINISH: begin
        item_o.kind       = PLAN_END;
        item_o.base       = (base_q < preambles_q) ? base_q : preambles_q;
        item_o.roots      = correlated_q;
        item_o.walk_short = (base_q < preambles_q);
      end
      default: ;
    endcase
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT(StartWhenIdle_A, start_i |-> state_q == PLAN_IDLE)
  `LNT_ASSERT(DivisorFloor_A, state_q == PLAN_LOAD |-> load_divisor >= work_t'(MinRestrictedNcs))
  `LNT_ASSERT(DivisorRange_A, state_q == PLAN_LOAD |-> load_divisor < work_t'(1 << ResidueW))
  `LNT_ASSERT(QuotientFits_A,
              state_q == PLAN_LOAD |-> int'(load_dividend) < (int'(load_divisor) << QuotW))
  `LNT_ASSERT(DividendRange_A, state_q == PLAN_LOAD |-> load_dividend < work_t'(1 << ResidueW))
  `LNT_ASSERT(ShiftAtLeastOne_A, state_q == PLAN_STORE && step_q == StepW'(1) |-> n_shift_q != '0)
  `LNT_ASSERT(
      ZonesInRange_A,
      state_q == PLAN_COUNT |-> 32'(product_q) + 32'(nb_shift_q) + 32'(nbb_shift_q) + 32'(nbbb_shift_q) <= MaxZones)
  `LNT_ASSERT(StartInRange_A, state_q == PLAN_STARTS |-> start_q + ncs_q <= Length)
  `LNT_ASSERT(StartsAscend_A, state_q == PLAN_STARTS && item_fire && !zone_last |=> start_q > $past
                              (start_q))
  `LNT_ASSERT(PlanStable_A, plan_valid_o && !plan_ready_i && !flush_i |=> plan_valid_o && $stable
                            (plan_o))
  `LNT_ASSERT(ItemStable_A, item_valid_o && !item_ready_i && !flush_i |=> item_valid_o && $stable
                            (item_o))
  `LNT_ASSERT(FlushIdles_A, flush_i |=> state_q == PLAN_IDLE)

  `LNT_COVER(CaseA1_C, state_q == PLAN_CASE && case_d == CASE_A1)
  `LNT_COVER(CaseA2_C, state_q == PLAN_CASE && case_d == CASE_A2)
  `LNT_COVER(CaseB1_C, state_q == PLAN_CASE && case_d == CASE_B1)
  `LNT_COVER(CaseB2_C, state_q == PLAN_CASE && case_d == CASE_B2)
  `LNT_COVER(CaseB3_C, state_q == PLAN_CASE && case_d == CASE_B3)
  `LNT_COVER(CaseB4_C, state_q == PLAN_CASE && case_d == CASE_B4)
  `LNT_COVER(CaseB5_C, state_q == PLAN_CASE && case_d == CASE_B5)
  `LNT_COVER(CaseB6_C, state_q == PLAN_CASE && case_d == CASE_B6)
  `LNT_COVER(SkippedRoot_C, plan_fire && zones_q == '0)
  `LNT_COVER(NoCorrelatedRoot_C, state_q == PLAN_FINISH && item_fire && correlated_q == '0)
  `LNT_COVER(EndByPreambles_C, plan_fire && last_q && by_preambles_q)
  `LNT_COVER(EndByList_C, plan_fire && last_q && !by_preambles_q)
  `LNT_COVER(ItemStall_C, item_valid_o && !item_ready_i)

endmodule
