# ============================================================================
# lnt_variants.tcl : one black box per parameter value of a block
# ============================================================================

# LNT_VARIANTS holds triples of block, parameter and value. A block whose
# instances differ in that parameter is synthesized apart once per value, as
# <block>_<value>, so each instance here gets a black box of that name.
set lnt_top $::env(DESIGN_NAME)
set lnt_blocks {}

foreach {block parameter value} $::env(LNT_VARIANTS) {
  set variant ${block}_${value}
  set instances [list $lnt_top/t:$block $lnt_top/r:$parameter=$value %i]
  select -assert-min 1 {*}$instances
  copy $block $variant
  chtype -set $variant {*}$instances
  lappend lnt_blocks $block
}

foreach block [lsort -unique $lnt_blocks] {
  select -assert-none $lnt_top/t:$block
}
hierarchy -check -top $lnt_top
