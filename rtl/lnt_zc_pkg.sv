// ============================================================================
// lnt_zc_pkg.sv : generator and correlator types
// ============================================================================

package lnt_zc_pkg;

  localparam int unsigned LraW = lnt_prach_pkg::LraW;
  localparam int unsigned GenLanes = lnt_prach_pkg::SamplesPerBeat;
  localparam int unsigned SetupSteps = 8;

  typedef logic [LraW-1:0] residue_t;

  // --------------------------------------------------------------------------
  // States
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    ZC_IDLE   = 3'd0,
    ZC_PREP   = 3'd1,
    ZC_SEARCH = 3'd2,
    ZC_SETUP  = 3'd3,
    ZC_FINAL  = 3'd4,
    ZC_READY  = 3'd5
  } zc_state_e;

  typedef enum logic [2:0] {
    CORR_IDLE  = 3'd0,
    CORR_WAIT  = 3'd1,
    CORR_PRIME = 3'd2,
    CORR_RUN   = 3'd3,
    CORR_DRAIN = 3'd4
  } corr_state_e;

  // Shift planner
  typedef enum logic [3:0] {
    PLAN_IDLE   = 4'd0,
    PLAN_DU     = 4'd1,
    PLAN_CASE   = 4'd2,
    PLAN_LOAD   = 4'd3,
    PLAN_DIVIDE = 4'd4,
    PLAN_STORE  = 4'd5,
    PLAN_COUNT  = 4'd6,
    PLAN_GIVE   = 4'd7,
    PLAN_HEAD   = 4'd8,
    PLAN_STARTS = 4'd9,
    PLAN_FINISH = 4'd10
  } plan_state_e;

  // Case of the shift plan tables, NONE when no condition holds
  typedef enum logic [3:0] {
    CASE_NONE = 4'd0,
    CASE_A1   = 4'd1,
    CASE_A2   = 4'd2,
    CASE_B1   = 4'd3,
    CASE_B2   = 4'd4,
    CASE_B3   = 4'd5,
    CASE_B4   = 4'd6,
    CASE_B5   = 4'd7,
    CASE_B6   = 4'd8
  } plan_case_e;

  // --------------------------------------------------------------------------
  // Correlator transform slots
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [lnt_prach_pkg::RootCountW-1:0] root;
    logic [lnt_prach_pkg::SymbolW-1:0]    group;
    logic [lnt_prach_pkg::SymbolW-1:0]    symbol;
    logic [lnt_prach_pkg::StreamW-1:0]    stream;
  } slot_t;

  typedef struct packed {
    logic [lnt_prach_pkg::StreamW-1:0]   bank;
    logic [lnt_prach_pkg::BankAddrW-1:0] base;
    logic [lnt_prach_pkg::RowW-1:0]      exp_row;
    logic                                lane1_valid;
    logic                                new_root;
    logic                                last_of_root;
    logic                                last_of_occasion;
  } slot_info_t;

  // --------------------------------------------------------------------------
  // Arithmetic modulo the sequence length
  // --------------------------------------------------------------------------
  function automatic residue_t mod_add(residue_t a, residue_t b, residue_t length);
    logic [LraW:0] total;
    total = (LraW + 1)'(a) + (LraW + 1)'(b);
    if (total >= (LraW + 1)'(length)) begin
      total = total - (LraW + 1)'(length);
    end
    return total[LraW-1:0];
  endfunction

  function automatic residue_t mod_sub(residue_t a, residue_t b, residue_t length);
    return (a >= b) ? a - b : a + length - b;
  endfunction

  // x / 2 modulo an odd length, for x below the length
  function automatic residue_t mod_half(residue_t value, residue_t length);
    logic [LraW:0] total;
    total = value[0] ? (LraW + 1)'(value) + (LraW + 1)'(length) : (LraW + 1)'(value);
    return LraW'(total >> 1);
  endfunction

endpackage
