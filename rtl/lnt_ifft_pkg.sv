// ============================================================================
// lnt_ifft_pkg.sv : inverse FFT pipeline types and arithmetic
// ============================================================================

package lnt_ifft_pkg;

  localparam int unsigned XfW = lnt_prach_pkg::XfW;
  localparam int unsigned IndexW = 8;
  localparam int unsigned TwiddleW = 18;
  localparam int unsigned DiffW = XfW + 1;
  localparam int unsigned ProductW = DiffW + TwiddleW;
  localparam int unsigned TwiddleFracW = 16;
  localparam int unsigned AgeW = 8;

  // --------------------------------------------------------------------------
  // Beat tag carried down the pipeline
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic              valid;
    logic              is_long;
    logic [IndexW-1:0] index;
  } side_t;

  // A half difference reaches +2^17, one bit beyond the transform width
  typedef struct packed {
    logic signed [DiffW-1:0] re;
    logic signed [DiffW-1:0] im;
  } diff_t;

  typedef struct packed {
    logic signed [TwiddleW-1:0] re;
    logic signed [TwiddleW-1:0] im;
  } twiddle_t;

  typedef struct packed {
    logic signed [ProductW-1:0] rr;
    logic signed [ProductW-1:0] ii;
    logic signed [ProductW-1:0] ri;
    logic signed [ProductW-1:0] ir;
  } products_t;

  localparam twiddle_t TwiddleOne = '{re: TwiddleW'(65536), im: '0};

  // --------------------------------------------------------------------------
  // Butterfly arithmetic
  // --------------------------------------------------------------------------
  function automatic logic signed [XfW-1:0] half_sum(logic signed [XfW-1:0] a,
                                                     logic signed [XfW-1:0] b);
    logic signed [XfW:0] total;
    total = (XfW + 1)'(a) + (XfW + 1)'(b) + (XfW + 1)'(1);
    return XfW'(total >>> 1);
  endfunction

  function automatic logic signed [DiffW-1:0] half_diff(logic signed [XfW-1:0] a,
                                                        logic signed [XfW-1:0] b);
    logic signed [DiffW:0] total;
    total = (DiffW + 1)'(a) - (DiffW + 1)'(b) + (DiffW + 1)'(1);
    return DiffW'(total >>> 1);
  endfunction

  function automatic lnt_prach_pkg::cplx18_t bfly_sum(lnt_prach_pkg::cplx18_t a,
                                                      lnt_prach_pkg::cplx18_t b);
    return '{re: half_sum(a.re, b.re), im: half_sum(a.im, b.im)};
  endfunction

  function automatic diff_t bfly_diff(lnt_prach_pkg::cplx18_t a, lnt_prach_pkg::cplx18_t b);
    return '{re: half_diff(a.re, b.re), im: half_diff(a.im, b.im)};
  endfunction

  function automatic lnt_prach_pkg::cplx18_t narrow(diff_t value);
    return '{re: value.re[XfW-1:0], im: value.im[XfW-1:0]};
  endfunction

  function automatic diff_t widen(lnt_prach_pkg::cplx18_t value);
    return '{re: DiffW'(value.re), im: DiffW'(value.im)};
  endfunction

  // sat18 of a value of any width
  function automatic logic signed [XfW-1:0] sat_xf(logic signed [ProductW:0] value);
    localparam logic signed [ProductW:0] Max = (ProductW + 1)'((1 << (XfW - 1)) - 1);
    localparam logic signed [ProductW:0] Min = -(ProductW + 1)'(1 << (XfW - 1));
    if (value > Max) begin
      return XfW'(Max);
    end
    if (value < Min) begin
      return XfW'(Min);
    end
    return value[XfW-1:0];
  endfunction

  // sat18(rnd(a - b, 16)) and sat18(rnd(a + b, 16)) of two products
  function automatic logic signed [XfW-1:0] round_diff(logic signed [ProductW-1:0] a,
                                                       logic signed [ProductW-1:0] b);
    logic signed [ProductW:0] total;
    total = (ProductW + 1)'(a) - (ProductW + 1)'(b) + (ProductW + 1)'(1 << (TwiddleFracW - 1));
    return sat_xf(total >>> TwiddleFracW);
  endfunction

  function automatic logic signed [XfW-1:0] round_sum(logic signed [ProductW-1:0] a,
                                                      logic signed [ProductW-1:0] b);
    logic signed [ProductW:0] total;
    total = (ProductW + 1)'(a) + (ProductW + 1)'(b) + (ProductW + 1)'(1 << (TwiddleFracW - 1));
    return sat_xf(total >>> TwiddleFracW);
  endfunction

  // Products by T = (65536, 0) and T = (0, 65536) of the last two stages
  function automatic lnt_prach_pkg::cplx18_t clip(diff_t value);
    return '{re: sat_xf((ProductW + 1)'(value.re)), im: sat_xf((ProductW + 1)'(value.im))};
  endfunction

  function automatic lnt_prach_pkg::cplx18_t rotate_j(diff_t value);
    logic signed [ProductW:0] negated;
    negated = -(ProductW + 1)'(value.im);
    return '{re: sat_xf(negated), im: sat_xf((ProductW + 1)'(value.re))};
  endfunction

endpackage
