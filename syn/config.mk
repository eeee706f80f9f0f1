# ============================================================================
# config.mk : OpenROAD flow configuration for ASAP7
# ============================================================================

LNT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# ----------------------------------------------------------------------------
# Build selection
# ----------------------------------------------------------------------------

# LNT_BUILD picks the file list and stream count, LNT_TOP a unit for layout.
# LNT_VARIANT names the work folder, so that a unit synthesized for the
# by-unit timing does not share one with the same unit laid out whole.
LNT_BUILD   ?= small
LNT_TOP     ?= lnt_prach_top
LNT_VARIANT ?= $(LNT_BUILD)

LNT_STREAMS_large := 16
LNT_STREAMS_small := 4
LNT_LANES_large   := 2
LNT_LANES_small   := 1

LNT_STREAMS := $(LNT_STREAMS_$(LNT_BUILD))
LNT_LANES   := $(LNT_LANES_$(LNT_BUILD))

ifeq ($(LNT_STREAMS),)
  $(error LNT_BUILD must be large or small, not '$(LNT_BUILD)')
endif

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------

LNT_FILELIST := $(LNT_ROOT)/rtl/lnt_prach_$(LNT_BUILD).f
LNT_ENTRIES  := $(shell sed -e 's://.*$$::' $(LNT_FILELIST))
LNT_INCDIRS  := $(patsubst +incdir+%,%,$(filter +incdir+%,$(LNT_ENTRIES)))
LNT_SOURCES  := $(addprefix $(LNT_ROOT)/,$(filter-out +% -%,$(LNT_ENTRIES)))

# A unit run reads the packages, the wrappers and the unit's own files, plus
# the units named in LNT_UNIT_DEPS (lnt_zc under lnt_corr, for example). A
# block below a unit takes the parameters its parent gives it from
# LNT_UNIT_PARAMS in place of the stream and lane counts of the build.
# LNT_UNIT_NAME names the run when one module is laid out with two parameter
# sets (two stages of lnt_ifft_sdf).
LNT_UNIT_DEPS   ?=
LNT_UNIT_PARAMS ?=

# The by-unit timing synthesizes the blocks named in LNT_BLACKBOXES on their
# own and leaves them as black boxes here. LNT_NETLISTS skips synthesis and
# links netlists made that way under LNT_TOP. LNT_NAME names the work folder
# of a block synthesized once per parameter value, and LNT_VARIANTS gives the
# instances of such a block their own black box (lnt_variants.tcl).
LNT_BLACKBOXES  ?=
LNT_NETLISTS    ?=
LNT_NAME        ?=
LNT_VARIANTS    ?=
LNT_UNIT_NAME   ?= $(LNT_TOP)
LNT_WRAPPERS  := lnt_fifo lnt_ram_sp lnt_ram_1r1w lnt_clk_gate lnt_rst_sync

ifeq ($(LNT_TOP),lnt_prach_top)
  LNT_VERILOG := $(LNT_SOURCES)
  LNT_PARAMS  := NUM_STREAMS $(LNT_STREAMS)
  LNT_NICK    := lnt_prach
else
  LNT_VERILOG := $(wildcard $(LNT_ROOT)/rtl/*_pkg.sv) \
                 $(foreach name,$(LNT_WRAPPERS),$(LNT_ROOT)/rtl/$(name).sv) \
                 $(foreach name,$(LNT_TOP) $(LNT_UNIT_DEPS), \
                   $(filter-out %_pkg.sv,$(wildcard $(LNT_ROOT)/rtl/$(name).sv \
                                                    $(LNT_ROOT)/rtl/$(name)_*.sv)))
  LNT_PARAMS  := $(or $(LNT_UNIT_PARAMS),NumStreams $(LNT_STREAMS) Lanes $(LNT_LANES))
  LNT_NICK    := $(or $(LNT_NAME),$(LNT_UNIT_NAME))
endif

ifneq ($(LNT_VARIANTS),)
  export LNT_VARIANTS
  export SYNTH_CANONICALIZE_TCL = $(LNT_ROOT)/syn/lnt_variants.tcl
endif

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------

export PLATFORM             = asap7
export DESIGN_NAME          = $(LNT_TOP)
export DESIGN_NICKNAME      = $(LNT_NICK)
export FLOW_VARIANT         = $(LNT_VARIANT)
export WORK_HOME            = $(LNT_ROOT)/build/syn

export VERILOG_FILES        = $(LNT_VERILOG)
export VERILOG_INCLUDE_DIRS = $(addprefix $(LNT_ROOT)/,$(LNT_INCDIRS))
export VERILOG_DEFINES      = -DLNT_ASAP7 -DSYNTHESIS
export VERILOG_TOP_PARAMS   = $(LNT_PARAMS)
export SDC_FILE             = $(LNT_ROOT)/syn/constraint.sdc
export SYNTH_BLACKBOXES     = $(LNT_BLACKBOXES)
export SYNTH_NETLIST_FILES  = $(LNT_NETLISTS)
export NUM_CORES            ?= $(shell nproc)

# Per-port budgets of a unit, which constraint.sdc reads when they exist
export LNT_BUDGET_SDC       = $(wildcard $(LNT_ROOT)/syn/budget/$(LNT_NICK).sdc)

# ----------------------------------------------------------------------------
# Synthesis
# ----------------------------------------------------------------------------

export SYNTH_HDL_FRONTEND   = slang
export SYNTH_ARGS           = -noabc

# The full design is synthesized hierarchically. Flattened, the large build
# spends more than 55 minutes in the coarse stage. read_slang gives every
# instance its own module, so lnt_dedup.tcl first maps equal bodies (the
# whitening and covariance lanes, for example) onto one module each, and
# modules above SYNTH_MINIMUM_KEEP_SIZE nand2 equivalents are kept whole.
ifeq ($(LNT_TOP)$(LNT_BLACKBOXES),lnt_prach_top)
  export SYNTH_HIERARCHICAL      = 1
  export SYNTH_MINIMUM_KEEP_SIZE = 1000
  export SYNTH_CANONICALIZE_TCL  = $(LNT_ROOT)/syn/lnt_dedup.tcl
endif

# Adders are mapped by ABC, not by the platform full-adder cells
export ADDER_MAP_FILE       =

# The platform keeps ICG* on its don't-use list, which only stops the mapper
# and the resizer from choosing it. The clock gate wrapper instantiates
# ICGx1_ASAP7_75t_R by name, and the synth target counts those instances.

# ----------------------------------------------------------------------------
# Macros
# ----------------------------------------------------------------------------

# Every macro the RAM wrappers can choose is used by the small build already
LNT_MACROS := fakeram_256x128 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS      = $(foreach macro,$(LNT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS      = $(foreach macro,$(LNT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY      = fake.*

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------

export CORNER               = WC
export CORNERS              = WC BC
export WC_LIB_FILES         = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES         = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

# A unit with more port bits than pin positions on the edge of its die gets a
# larger die. lnt_ingress has 4,851 port bits, which need 466 um, and at 20%
# its perimeter is 435 um, so it is floorplanned at 16%. lnt_seq has 4,954
# port bits, which need 482 um, and at 16% its perimeter is 473 um, so it is
# floorplanned at 14% (506 um).
LNT_UTILIZATION_lnt_ingress := 16
LNT_UTILIZATION_lnt_seq     := 14

export CORE_UTILIZATION     ?= $(or $(LNT_UTILIZATION_$(LNT_TOP)),40)
export CORE_ASPECT_RATIO    ?= 1
export CORE_MARGIN          ?= 2
export MACRO_PLACE_HALO     = 2 2

# lnt_occ_buf places its 16 macros by script, in two rows whose clock pins
# meet in the gap between them, with its clock pin on the die edge in line
# with that gap. The automatic placement spread the macro clock pins over the
# die, the macro clock arrived up to 500 ps late at BC, and the write pins,
# whose inputs change 471 ps after the ideal edge, needed 1,663 hold buffers
# that did not fit beside the macros.
ifeq ($(LNT_TOP),lnt_occ_buf)
  export MACRO_PLACEMENT_TCL = $(LNT_ROOT)/syn/lnt_occ_buf_macros.tcl
  export IO_CONSTRAINTS      = $(LNT_ROOT)/syn/lnt_occ_buf_pins.tcl
endif

# ----------------------------------------------------------------------------
# Timing repair
# ----------------------------------------------------------------------------

# Units and blocks with RAM macros have hold repaired to 20 ps instead of 0.
# In lnt_desc_q the routed parasitics took up to 8.8 ps back from the hold
# repaired after global routing, on the macro write pins. lnt_ifft_sdf holds
# the delay lines of both stages laid out for lnt_ifft, and lnt_det and
# lnt_ifft are listed for a full-size run of their own targets.
LNT_HOLD_MARGIN_UNITS := lnt_desc_q lnt_occ_buf lnt_rpt lnt_beam_weights lnt_ifft_sdf \
                         lnt_det lnt_ifft

ifneq ($(filter $(LNT_TOP),$(LNT_HOLD_MARGIN_UNITS)),)
  export HOLD_SLACK_MARGIN = 20
endif
