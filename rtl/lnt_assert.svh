// ============================================================================
// lnt_assert.svh : assertion macros
// ============================================================================

`ifndef LNT_ASSERT_SVH
`define LNT_ASSERT_SVH

`ifndef SYNTHESIS

// ----------------------------------------------------------------------------
// Concurrent assertions
// ----------------------------------------------------------------------------

`define LNT_ASSERT_CLK(__name, __prop, __clk, __rst_n)                         \
  __name : assert property (@(posedge __clk) disable iff (!(__rst_n)) (__prop)) \
  else $error("%m failed");

`define LNT_ASSERT(__name, __prop) \
  `LNT_ASSERT_CLK(__name, __prop, clk_i, rst_ni)

`define LNT_ASSUME_CLK(__name, __prop, __clk, __rst_n)                         \
  __name : assume property (@(posedge __clk) disable iff (!(__rst_n)) (__prop)) \
  else $error("%m failed");

`define LNT_ASSUME(__name, __prop) \
  `LNT_ASSUME_CLK(__name, __prop, clk_i, rst_ni)

`define LNT_COVER_CLK(__name, __prop, __clk, __rst_n)                         \
  __name : cover property (@(posedge __clk) disable iff (!(__rst_n)) (__prop));

`define LNT_COVER(__name, __prop) \
  `LNT_COVER_CLK(__name, __prop, clk_i, rst_ni)

`define LNT_ASSERT_KNOWN(__name, __sig) \
  `LNT_ASSERT_CLK(__name, !$isunknown(__sig), clk_i, rst_ni)

// ----------------------------------------------------------------------------
// Elaboration checks
// ----------------------------------------------------------------------------

`define LNT_ASSERT_INIT(__name, __expr) \
  initial begin : __name                \
    assert (__expr)                     \
    else $fatal(1, "%m failed");        \
  end

`else

`define LNT_ASSERT_CLK(__name, __prop, __clk, __rst_n)
`define LNT_ASSERT(__name, __prop)
`define LNT_ASSUME_CLK(__name, __prop, __clk, __rst_n)
`define LNT_ASSUME(__name, __prop)
`define LNT_COVER_CLK(__name, __prop, __clk, __rst_n)
`define LNT_COVER(__name, __prop)
`define LNT_ASSERT_KNOWN(__name, __sig)
`define LNT_ASSERT_INIT(__name, __expr)

`endif

`endif
