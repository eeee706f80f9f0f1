// ============================================================================
// lnt_ifft_pkg.sv : inverse FFT pipeline types and arithmetic
// ============================================================================

package lnt_ifft_pkg;

  localparam int unsigned XfW = lnt_prach_pkg::XfW;
  localparam int unsigned IndexW = 8;
  localparam int unsigned TwiddleW = 18;
  localparam int unsigned ProductW = XfW + TwiddleW;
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
  localparam logic signed [XfW-1:0] XfMax = XfW'((1 << (XfW - 1)) - 1);
  localparam logic signed [XfW-1:0] XfMin = -XfW'(1 << (XfW - 1));

  function automatic logic signed [XfW-1:0] half_sum(logic signed [XfW-1:0] a,
                                                     logic signed [XfW-1:0] b);
    logic signed [XfW:0] total;
    total = (XfW + 1)'(a) + (XfW + 1)'(b) + (XfW + 1)'(1);
    return XfW'(total >>> 1);
  endfunction

  // sat18(fl(a - b + 1, 1)), where only +2^17 is out of range
  function automatic logic signed [XfW-1:0] half_diff(logic signed [XfW-1:0] a,
                                                      logic signed [XfW-1:0] b);
    logic signed [XfW+1:0] total;
    total = (XfW + 2)'(a) - (XfW + 2)'(b) + (XfW + 2)'(1);
    total = total >>> 1;
    return (total > (XfW + 2)'(XfMax)) ? XfMax : XfW'(total);
  endfunction

  // -sat18(fl(a - b + 1, 1)) taken as fl(b - a, 1) with -2^17 raised by one,
  // so the negation runs beside the subtraction instead of after it
  function automatic logic signed [XfW-1:0] half_diff_negated(logic signed [XfW-1:0] a,
                                                              logic signed [XfW-1:0] b);
    logic signed [  XfW:0] total;
    logic signed [XfW-1:0] half;
    total = (XfW + 1)'(b) - (XfW + 1)'(a);
    half  = XfW'(total >>> 1);
    return (half == XfMin) ? XfMin + XfW'(1) : half;
  endfunction

  function automatic lnt_prach_pkg::cplx18_t bfly_sum(lnt_prach_pkg::cplx18_t a,
                                                      lnt_prach_pkg::cplx18_t b);
    return '{re: half_sum(a.re, b.re), im: half_sum(a.im, b.im)};
  endfunction

  function automatic lnt_prach_pkg::cplx18_t bfly_diff(lnt_prach_pkg::cplx18_t a,
                                                       lnt_prach_pkg::cplx18_t b);
    return '{re: half_diff(a.re, b.re), im: half_diff(a.im, b.im)};
  endfunction

  // Difference times +j
  function automatic lnt_prach_pkg::cplx18_t bfly_diff_turned(lnt_prach_pkg::cplx18_t a,
                                                              lnt_prach_pkg::cplx18_t b);
    return '{re: half_diff_negated(a.im, b.im), im: half_diff(a.re, b.re)};
  endfunction

  // --------------------------------------------------------------------------
  // Twiddle product rounding
  // --------------------------------------------------------------------------

  // sat18 of a value of any width
  function automatic logic signed [XfW-1:0] sat_xf(logic signed [ProductW:0] value);
    if (value > (ProductW + 1)'(XfMax)) begin
      return XfMax;
    end
    if (value < (ProductW + 1)'(XfMin)) begin
      return XfMin;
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

endpackage
