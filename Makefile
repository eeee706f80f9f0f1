# ============================================================================
# Makefile : lint, elaboration and regression
# ============================================================================

BUILDS          := large small
TOP             := lnt_prach_top
STREAMS_large   := 16
STREAMS_small   := 4
FILELIST_large  := rtl/lnt_prach_large.f
FILELIST_small  := rtl/lnt_prach_small.f

VERILATOR_WAIVERS := rtl/lint/verilator.vlt
SLANG_FLAGS       := -Werror
BUILD_DIR         := build
JOBS              ?= $(shell nproc)
TESTS             ?= *

LINT_TARGETS := $(addprefix lint-,$(BUILDS))
ELAB_TARGETS := $(addprefix elab-,$(BUILDS))

.PHONY: all lint elab test detection gain doppler beam clean $(LINT_TARGETS) $(ELAB_TARGETS)

all: lint elab test

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------

lint: $(LINT_TARGETS)

$(LINT_TARGETS): lint-%:
	verilator --lint-only -Wall --quiet-stats $(VERILATOR_WAIVERS) -f $(FILELIST_$*) \
	  --top-module $(TOP) -GNUM_STREAMS=$(STREAMS_$*)
	slang $(SLANG_FLAGS) -f $(FILELIST_$*) --top $(TOP) -G NUM_STREAMS=$(STREAMS_$*) \
	  > $(BUILD_DIR)/lint/$*.slang.log || { cat $(BUILD_DIR)/lint/$*.slang.log; exit 1; }
	@echo "lint $*: PASS (verilator, slang)"

$(LINT_TARGETS): | $(BUILD_DIR)/lint

# ----------------------------------------------------------------------------
# Elaboration
# ----------------------------------------------------------------------------

# Latches are allowed only in the clock gate model, which keeps its own module
# name because read_slang runs with --keep-hierarchy. read_slang gives a
# variable that is never assigned a constant x driver, which check does not
# report, so that case is left to the Verilator UNDRIVEN warning in lint.
ELAB_SCRIPT = \
  read_slang -DSYNTHESIS --keep-hierarchy -f $(FILELIST_$*) --top $(TOP) \
    -G NUM_STREAMS=$(STREAMS_$*); \
  hierarchy -check -top $(TOP); \
  proc; \
  select -assert-none t:$$*latch* lnt_clk_gate$$*/* %d; \
  flatten; \
  check -assert; \
  tee -q -o $(BUILD_DIR)/elab/$*.stat stat

elab: $(ELAB_TARGETS)

$(ELAB_TARGETS): elab-%:
	yosys -q -l $(BUILD_DIR)/elab/$*.log -p '$(ELAB_SCRIPT)'
	@echo "elab $*: PASS ($$(awk '/ cells$$/ {print $$1; exit}' $(BUILD_DIR)/elab/$*.stat) cells," \
	  "latches only in lnt_clk_gate, check -assert clean)"

$(ELAB_TARGETS): | $(BUILD_DIR)/elab

# ----------------------------------------------------------------------------
# Regression
# ----------------------------------------------------------------------------

# COVERAGE=1 builds every test with line and user coverage under
# build/coverage, prints the same test table and then the coverage table, and
# fails on a failed test or on a missed coverage goal. make coverage is that
# run, so CI calls make coverage in place of make test and no test runs twice.
COVERAGE ?= 0

ifeq ($(COVERAGE),1)
test: coverage
else
test:
	python3 dv/run_tests.py --jobs $(JOBS) --filter '$(TESTS)'
endif

# The full detection set of 2,000 occasions, outside CI
detection:
	python3 -m dv.stim.detection_run --jobs $(JOBS) --out $(CURDIR)/$(BUILD_DIR)/detection

# Covariance sources compared in the float model, outside CI
gain:
	python3 -m dv.stim.gain_study --jobs $(JOBS)

# Restricted sets against frequency offset in the float model, outside CI
doppler:
	python3 -m dv.stim.doppler_study --jobs $(JOBS)

# Beam domain against interference in the float model, outside CI
beam:
	python3 -m dv.stim.beam_study --jobs $(JOBS)

# ----------------------------------------------------------------------------
# Housekeeping
# ----------------------------------------------------------------------------

$(BUILD_DIR)/lint $(BUILD_DIR)/elab:
	mkdir -p $@

clean:
	rm -rf $(BUILD_DIR)

# ============================================================================
# Synthesis and layout
# ============================================================================

# The stock OpenROAD flow reads syn/config.mk, and LNT_BUILD picks the build.
# ORFS work folders are kept under build/syn.
SYN_DIR      := $(BUILD_DIR)/syn
SYN_CONFIG   := $(CURDIR)/syn/config.mk
SYN_REPORT   := python3 syn/lnt_syn_report.py
SYN_CORES    ?= $(shell nproc)
SYN_FLOW      = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                DESIGN_CONFIG=$(SYN_CONFIG) NUM_CORES=$(SYN_CORES)
SYN_WORK      = $(SYN_DIR)/$(1)/asap7/$(2)/$(3)

# The units of the small build add up to more than 320,000 cells after
# synthesis, far past the 40,000 cells that lay out in about an hour. make pnr
# therefore lays out each unit of the small build on its own, and the top-level
# glue is only synthesized. lnt_white, lnt_ifft, lnt_det, lnt_corr and lnt_beam
# are past 40,000 cells alone and have no smaller legal stream or lane count,
# so make pnr lays out blocks they instantiate instead (PNR_PARTS). Their own
# targets are kept for a full-size run.
PNR_BUILD    := small
PNR_WHOLE    := lnt_pwr lnt_regs lnt_desc_q lnt_ingress lnt_occ_buf lnt_seq \
                lnt_cov lnt_chol lnt_comb lnt_rpt
PNR_PARTS    := lnt_white_lane lnt_white_out lnt_ifft_sdf lnt_ifft_sdf_even lnt_det_acc \
                lnt_det_thresh lnt_det_scan lnt_det_rscan lnt_zc lnt_beam_lane lnt_beam_weights
PNR_SPLIT    := lnt_white lnt_ifft lnt_det lnt_corr lnt_beam
PNR_UNITS    := $(PNR_WHOLE) $(PNR_PARTS)

# Blocks below a unit are given the parameters of their instance in the
# small build. lnt_ifft is represented by its last two stages, the last with
# the twiddle multiplier and the one before without, as stages 1, 3 and 5 are
# past 40,000 cells each. lnt_det is represented by its accumulator,
# threshold and both scan blocks. Of lnt_corr only lnt_zc is laid out.
# lnt_beam is represented by one MAC lane and its weight memory block. A run
# with a module of another name gives the module in PNR_TOP.
PNR_TOP_lnt_ifft_sdf_even    := lnt_ifft_sdf
PNR_DEPS_lnt_corr            := lnt_zc lnt_shift_plan
PNR_DEPS_lnt_ifft_sdf        := lnt_ifft_delay lnt_ifft_twiddle
PNR_DEPS_lnt_ifft_sdf_even   := lnt_ifft_delay lnt_ifft_twiddle
PNR_DEPS_lnt_det_scan        := lnt_det_zone lnt_det_noise lnt_det_thresh lnt_det_mult lnt_det_norm
PNR_DEPS_lnt_det_rscan       := lnt_det_metric lnt_det_zone lnt_det_noise lnt_det_quot \
                                lnt_det_thresh lnt_det_mult lnt_det_norm
PNR_DEPS_lnt_det_thresh      := lnt_det_mult lnt_det_norm
PNR_PARAMS_lnt_white_lane    := NumStreams 4 XWidth 30
PNR_PARAMS_lnt_white_out     := NumStreams 4 XWidth 30
PNR_PARAMS_lnt_ifft_sdf      := Lanes 1 Stage 7
PNR_PARAMS_lnt_ifft_sdf_even := Lanes 1 Stage 6
PNR_PARAMS_lnt_det_acc       := Lanes 1

# ----------------------------------------------------------------------------
# Timing queries
# ----------------------------------------------------------------------------

# The query prints the worst slack, the violating endpoint count (up to 1000)
# and the 20 slowest endpoints for setup and hold at both corners. A path
# starts at the first register clock pin found walking back from its end, or
# at its input port. Argument 1 turns recovery and removal checks on or off.
# They are off after synthesis only, because the reset net is not buffered
# before placement.
SYN_STA = \
  set sta_recovery_removal_checks_enabled $(1); \
  foreach {kind scene} {max WC max BC min WC min BC} { \
    set ends [find_timing_paths -path_delay $$kind -scenes $$scene \
      -group_path_count 1000 -endpoint_path_count 1 -sort_by_slack]; \
    if {[llength $$ends] == 0} { puts "LNT_WORST $$kind $$scene none 0"; continue }; \
    set violators 0; \
    foreach end $$ends { if {[$$end slack] < 0} { incr violators } }; \
    puts "LNT_WORST $$kind $$scene [sta::format_time [[lindex $$ends 0] slack] 1] $$violators"; \
    foreach end [lrange $$ends 0 19] { \
      set pins [[$$end path] pins]; \
      set start [lindex $$pins end]; \
      foreach pin $$pins { if {[get_property $$pin is_register_clock]} { set start $$pin; break } }; \
      puts "LNT_PATH $$kind $$scene [sta::format_time [$$end slack] 1] [get_full_name $$start] [get_full_name [$$end pin]]" \
    } \
  };

# A signal net with two or more terminals and no wire is unrouted
SYN_UNROUTED = \
  set unrouted 0; \
  foreach net [[ord::get_db_block] getNets] { \
    set terminals [expr {[$$net getITermCount] + [$$net getBTermCount]}]; \
    if {[$$net getSigType] in {SIGNAL CLOCK} && $$terminals > 1 && [$$net getWire] eq "NULL"} { \
      incr unrouted \
    } \
  }; \
  puts "LNT_UNROUTED $$unrouted";

# Cells are counted by master in the flattened database, with the area in um2
SYN_COUNT = \
  set micron [[ord::get_db_tech] getDbUnitsPerMicron]; \
  array set count {}; array set size {}; \
  foreach inst [[ord::get_db_block] getInsts] { \
    set master [$$inst getMaster]; set name [$$master getName]; \
    if {![info exists count($$name)]} { \
      set count($$name) 0; \
      set size($$name) [expr {double([$$master getWidth]) * [$$master getHeight] / $$micron / $$micron}] \
    }; \
    incr count($$name) \
  }; \
  foreach name [lsort [array names count]] { \
    puts "LNT_MASTER $$name $$count($$name) [format %.4f $$size($$name)]" \
  };

# ----------------------------------------------------------------------------
# Synthesis of both builds
# ----------------------------------------------------------------------------

SYNTH_TARGETS := synth-small

.PHONY: synth pnr power-ffs syn-flow-home synth-large $(SYNTH_TARGETS)

syn-flow-home:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "FLOW_HOME does not point to the OpenROAD flow scripts"; exit 1; }

synth: synth-large $(SYNTH_TARGETS)

# Every unit is present and every memory above SYNTH_MEMORY_MAX_BITS stops
# the run. The report fails on a missing section or a negative slack.
$(SYNTH_TARGETS): synth-%: syn-flow-home | $(SYN_DIR)
	$(SYN_FLOW) LNT_BUILD=$* synth
	echo '$(call SYN_STA,0) $(SYN_COUNT) exit' | \
	  $(SYN_FLOW) LNT_BUILD=$* GUI_TIMING=1 open_synth > $(SYN_DIR)/synth_$*_sta.log 2>&1
	$(SYN_REPORT) synth --top $(TOP) --build $* --require-gates \
	  --logs $(call SYN_WORK,logs,lnt_prach,$*) \
	  --sta $(SYN_DIR)/synth_$*_sta.log > $(SYN_DIR)/synth_$*.txt; \
	  status=$$?; cat $(SYN_DIR)/synth_$*.txt; exit $$status

# ----------------------------------------------------------------------------
# Hold between units of the small build
# ----------------------------------------------------------------------------

# A unit laid out alone sees a minimum port delay of 20% of the period, so no
# layout judges hold between two units. make hold-units times it on the
# netlist of make synth-small, with each register and macro clock pin given
# the clock latency of a laid-out unit. The launch clock arrives at the lowest
# latency and the capture clock at the highest plus HOLD_ROOT_SKEW. Only
# paths from a clock pin of one unit to a pin of another are counted, and the
# cells of the top netlist itself count as the unit top.
#
# The range (ps, rising edge) spans the sink latencies of the units laid out
# so far: lnt_ingress after routing, and lnt_desc_q, lnt_seq and lnt_rpt after
# global routing. HOLD_ROOT_SKEW is the skew allowed to the top-level tree
# between the clock roots of the units and the flops of the top. It is about
# the hold skew CTS reached inside lnt_ingress and lnt_seq (45 and 48 ps), and
# it is not scaled down at BC.
HOLD_LATENCY_WC := 139 364
HOLD_LATENCY_BC := 88 286
HOLD_ROOT_SKEW  := 50
HOLD_ODB        := $(call SYN_WORK,results,lnt_prach,small)/1_synth.odb

# Unit of a pin name, or top for a cell of the top netlist
PIN_UNIT = [expr {[llength [split $(1) /]] > 2 ? [lindex [split $(1) /] 0] : "top"}]

# Recovery and removal checks are off as in the synthesis query. The clock
# pins come from all_registers, which holds the macro clock pins too, because
# a search of every pin of the netlist took 2 GB. Each search starts from the
# clock pins of one unit, so that a path inside a unit cannot hide a slower
# path from another unit to the same endpoint.
HOLD_UNITS = \
  set sta_recovery_removal_checks_enabled 0; \
  array set sinks {}; \
  set clock_pins [all_registers -clock_pins]; \
  foreach pin $$clock_pins { lappend sinks($(call PIN_UNIT,[get_full_name $$pin])) $$pin }; \
  foreach {scene early late} {WC $(HOLD_LATENCY_WC) BC $(HOLD_LATENCY_BC)} { \
    set late [expr {$$late + $(HOLD_ROOT_SKEW)}]; \
    set_clock_latency -min $$early $$clock_pins; \
    set_clock_latency -max $$late $$clock_pins; \
    puts "LNT_LATENCY $$scene $$early $$late [llength $$clock_pins]"; \
    array unset worst; array unset pair_slack; array unset pair_text; \
    foreach launch [array names sinks] { \
      foreach end [find_timing_paths -path_delay min -scenes $$scene -from $$sinks($$launch) \
          -group_path_count 100000000 -endpoint_path_count 1] { \
        set name [get_full_name [$$end pin]]; \
        set capture $(call PIN_UNIT,$$name); \
        if {[string first / $$name] < 0 || $$capture eq $$launch} { continue }; \
        set slack [$$end slack]; \
        if {![info exists worst($$name)] || $$slack < $$worst($$name)} { set worst($$name) $$slack }; \
        set key "$$launch $$capture"; \
        if {[info exists pair_slack($$key)] && $$slack >= $$pair_slack($$key)} { continue }; \
        set pins [[$$end path] pins]; \
        set start [lindex $$pins end]; \
        foreach pin $$pins { if {[get_property $$pin is_register_clock]} { set start $$pin; break } }; \
        set pair_slack($$key) $$slack; \
        set pair_text($$key) "[get_full_name $$start] $$name" \
      } \
    }; \
    set violators 0; \
    foreach name [array names worst] { if {$$worst($$name) < 0} { incr violators } }; \
    puts "LNT_HOLD $$scene [array size worst] $$violators [array size pair_slack]"; \
    foreach key [array names pair_slack] { \
      puts "LNT_HOLD_PAIR $$scene [sta::format_time $$pair_slack($$key) 1] $$key $$pair_text($$key)" \
    } \
  };

.PHONY: hold-units

hold-units: syn-flow-home | $(SYN_DIR)
	@test -f $(HOLD_ODB) || { echo "hold-units: no $(HOLD_ODB), run make synth-small first"; exit 1; }
	echo '$(HOLD_UNITS) exit' | $(UNIT_TIME) $(SYN_FLOW) LNT_BUILD=small GUI_TIMING=1 open_synth \
	  > $(SYN_DIR)/hold_units_sta.log 2>&1
	$(SYN_REPORT) hold --top $(TOP) --build small --sta $(SYN_DIR)/hold_units_sta.log \
	  > $(SYN_DIR)/hold_units.txt; \
	  status=$$?; cat $(SYN_DIR)/hold_units.txt; exit $$status

# ----------------------------------------------------------------------------
# Synthesis unit by unit
# ----------------------------------------------------------------------------

# The large build does not finish as one synthesis run, so synth-large
# synthesizes every unit flat on its own, at the parameters of its instance,
# and the top level with the units as black boxes. The netlists are then
# linked under lnt_prach_top and timed whole, so every path between units is
# timed from flop to flop. synth-units-small runs the same flow on the small
# build.
#
# The largest units are split by the blocks they instantiate (UNIT_PARTS),
# which are synthesized on their own and left as black boxes in the unit, so
# the 16 whitening lanes and the 8 covariance lanes share one netlist each. A
# block whose instances differ in a parameter is synthesized once per value.
#
# The flow does not see a change of these variables, only of the sources, so
# a unit whose split changes needs its work folders under build/syn removed.
UNIT_SYN_BUILDS  := $(BUILDS)
UNIT_SYN_UNITS   := lnt_ifft lnt_white lnt_det lnt_corr lnt_cov lnt_comb lnt_chol lnt_seq \
                    lnt_desc_q lnt_ingress lnt_rpt lnt_occ_buf lnt_regs lnt_pwr lnt_beam
UNIT_SYN_JOBS    ?= 3
LANES_large      := 2
LANES_small      := 1
COV_SLOTS_large  := 17
COV_SLOTS_small  := 5
COV_SLOT_W_large := 5
COV_SLOT_W_small := 3

UNIT_PARTS_lnt_prach_top := $(UNIT_SYN_UNITS)
UNIT_PARTS_lnt_ifft      := $(addprefix lnt_ifft_sdf.,0 1 2 3 4 5 6 7)
UNIT_PARTS_lnt_white     := lnt_white_lane lnt_white_out
UNIT_PARTS_lnt_cov       := lnt_cov_lane
UNIT_PARTS_lnt_det       := lnt_det_acc lnt_det_scan
UNIT_PARTS_lnt_corr      := lnt_zc
UNIT_PARTS_lnt_beam      := lnt_beam_lane

UNIT_DEPS_lnt_corr       := lnt_zc lnt_shift_plan
UNIT_DEPS_lnt_ifft_sdf   := lnt_ifft_delay lnt_ifft_twiddle
UNIT_DEPS_lnt_det_scan   := lnt_det_zone lnt_det_noise lnt_det_thresh lnt_det_mult lnt_det_norm

# The stages of lnt_ifft differ in their Stage parameter. Each is
# synthesized as lnt_ifft_sdf_<stage>, and syn/lnt_variants.tcl gives every
# instance in lnt_ifft a black box of that name.
UNIT_VARIANT_lnt_ifft_sdf := Stage

# Parameters of the blocks, argument 1 is the build and 2 the stage
UNIT_PARAMS_lnt_ifft_sdf   = Lanes $(LANES_$(1)) Stage $(2)
UNIT_PARAMS_lnt_white_lane = NumStreams $(STREAMS_$(1)) XWidth 30
UNIT_PARAMS_lnt_white_out  = NumStreams $(STREAMS_$(1)) XWidth 30
UNIT_PARAMS_lnt_cov_lane   = Slots $(COV_SLOTS_$(1)) SlotW $(COV_SLOT_W_$(1)) AccW 44
UNIT_PARAMS_lnt_det_acc    = Lanes $(LANES_$(1))

# A module and its blocks
UNIT_TREE     = $(1) $(foreach part,$(UNIT_PARTS_$(1)),$(call UNIT_TREE,$(part)))

# Netlist and flow variables, argument 1 is the build and 2 the module. A
# module written lnt_ifft_sdf.3 is the block lnt_ifft_sdf at stage 3.
UNIT_NICK     = $(if $(filter lnt_prach_top,$(1)),lnt_prach,$(subst .,_,$(1)))
UNIT_INDEX    = $(patsubst .%,%,$(suffix $(1)))
UNIT_VARIANTS = $(foreach part,$(UNIT_PARTS_$(1)),$(if $(suffix $(part)),\
                  $(basename $(part)) $(UNIT_VARIANT_$(basename $(part))) $(call UNIT_INDEX,$(part))))
UNIT_NETLIST  = $(CURDIR)/$(call SYN_WORK,results,$(call UNIT_NICK,$(2)),$(1)_units)/1_2_yosys.v
UNIT_SYN_VARS = LNT_BUILD=$(1) LNT_VARIANT=$(1)_units LNT_TOP=$(basename $(2)) \
                LNT_NAME=$(call UNIT_NICK,$(2)) LNT_BLACKBOXES="$(sort $(basename $(UNIT_PARTS_$(2))))" \
                LNT_VARIANTS="$(strip $(call UNIT_VARIANTS,$(2)))" \
                LNT_UNIT_DEPS="$(UNIT_DEPS_$(basename $(2)))" \
                LNT_UNIT_PARAMS="$(call UNIT_PARAMS_$(basename $(2)),$(1),$(call UNIT_INDEX,$(2)))"
UNIT_LINK_VARS = LNT_BUILD=$(1) LNT_VARIANT=$(1)_linked LNT_TOP=$(2) \
                 LNT_NETLISTS="$(foreach module,$(call UNIT_TREE,$(2)),$(call UNIT_NETLIST,$(1),$(module)))"
UNIT_DIR      = $(SYN_DIR)/units_$(1)

# Build and module of a target stem such as large-lnt_white
UNIT_BUILD    = $(firstword $(subst -, ,$*))
UNIT_MODULE   = $(word 2,$(subst -, ,$*))

# A unit is timed inside, from register to register, because its port budget
# is judged in the linked top. Its port delays are removed, which leaves the
# ports unconstrained. The top is timed whole.
UNIT_INSIDE   = unset_input_delay -clock clk_i [all_inputs]; unset_output_delay -clock clk_i [all_outputs];
UNIT_STA      = $(if $(filter lnt_prach_top,$(1)),$(call SYN_STA,0) $(UNIT_PAIRS),$(UNIT_INSIDE) $(call SYN_STA,0))

# Setup paths at WC with less than half a period of slack that have logic in
# more than one unit, the slowest for each pair of start and end unit. Paths
# from or to a port are left out, and a cell of the top netlist itself is
# glue logic of the top.
UNIT_PAIRS = \
  array set pair_slack {}; \
  set half [expr {[get_property [get_clocks clk_i] period] / 2.0}]; \
  foreach end [find_timing_paths -path_delay max -scenes WC -group_path_count 100000 \
      -endpoint_path_count 1 -slack_max $$half] { \
    set pins [[$$end path] pins]; set units {}; set start [lindex $$pins end]; \
    foreach pin $$pins { \
      set name [get_full_name $$pin]; \
      set unit $(call PIN_UNIT,$$name); \
      if {$$unit ni $$units} { lappend units $$unit }; \
      if {[get_property $$pin is_register_clock]} { set start $$pin; break } \
    }; \
    if {[llength $$units] < 2} { continue }; \
    if {[string first / [get_full_name $$start]] < 0 || \
        [string first / [get_full_name [$$end pin]]] < 0} { continue }; \
    set key "[lindex $$units end] [lindex $$units 0]"; \
    if {![info exists pair_slack($$key)] || [$$end slack] < $$pair_slack($$key)} { \
      set pair_slack($$key) [$$end slack]; \
      set pair_text($$key) "[join [lreverse $$units] ,] [get_full_name $$start] [get_full_name [$$end pin]]" \
    } \
  }; \
  puts "LNT_PAIRS [array size pair_slack]"; \
  foreach key [array names pair_slack] { \
    puts "LNT_PAIR [sta::format_time $$pair_slack($$key) 1] $$key $$pair_text($$key)" \
  };
UNIT_WHOLE    = $(if $(filter lnt_prach_top,$(1)),--whole --require-gates)
UNIT_TIME     := /usr/bin/time -f 'LNT_RUN %e %M' env

UNIT_MODULES  := $(call UNIT_TREE,lnt_prach_top)
UNIT_NET_TARGETS  := $(foreach build,$(UNIT_SYN_BUILDS),$(addprefix synth-net-$(build)-,$(UNIT_MODULES)))
UNIT_UNIT_TARGETS := $(foreach build,$(UNIT_SYN_BUILDS),\
                       $(addprefix synth-unit-$(build)-,$(UNIT_SYN_UNITS) lnt_prach_top))
UNIT_BUILD_TARGETS := $(addprefix synth-units-,$(UNIT_SYN_BUILDS))

.PHONY: $(UNIT_NET_TARGETS) $(UNIT_UNIT_TARGETS) $(UNIT_BUILD_TARGETS)

synth-large: synth-units-large

# Units run side by side, the longest first, each on one core
$(UNIT_BUILD_TARGETS): synth-units-%: syn-flow-home | $(SYN_DIR)
	@mkdir -p $(call UNIT_DIR,$*)
	-$(MAKE) --no-print-directory -k -j $(UNIT_SYN_JOBS) $(addprefix synth-unit-$*-,$(UNIT_SYN_UNITS)) \
	  synth-net-$*-lnt_prach_top
	-$(MAKE) --no-print-directory synth-unit-$*-lnt_prach_top
	$(SYN_REPORT) units --top $(TOP) --build $* --units $(UNIT_SYN_UNITS) \
	  --folder $(call UNIT_DIR,$*) > $(SYN_DIR)/synth_units_$*.txt; \
	  status=$$?; cat $(SYN_DIR)/synth_units_$*.txt; exit $$status

# The timer reads no parameter values on an instance, so they are dropped
# from the black box instances of a netlist. They are already fixed by the
# netlist of the block.
UNIT_PLAIN = if grep -q '^  [A-Za-z_][A-Za-z0-9_]* \#($$' $(1); then \
  awk '/^  [A-Za-z_][A-Za-z0-9_]* \#\($$/ { type = $$1; skip = 1; next } \
  skip && /^  \) / { sub(/^  \) /, "  " type " "); skip = 0 } !skip { print }' $(1) > $(1).plain && \
  mv $(1).plain $(1); fi

$(UNIT_NET_TARGETS): synth-net-%: syn-flow-home
	$(SYN_FLOW) NUM_CORES=1 $(call UNIT_SYN_VARS,$(UNIT_BUILD),$(UNIT_MODULE)) \
	  $(call UNIT_NETLIST,$(UNIT_BUILD),$(UNIT_MODULE))
	$(call UNIT_PLAIN,$(call UNIT_NETLIST,$(UNIT_BUILD),$(UNIT_MODULE)))
	$(if $(call UNIT_INDEX,$(UNIT_MODULE)),! grep -q '^module $(basename $(UNIT_MODULE))\b' $(call UNIT_NETLIST,$(UNIT_BUILD),$(UNIT_MODULE)) || \
	  sed -i 's/^module $(basename $(UNIT_MODULE))\b/module $(call UNIT_NICK,$(UNIT_MODULE))/' \
	  $(call UNIT_NETLIST,$(UNIT_BUILD),$(UNIT_MODULE)))

# Link the module with its blocks, time it and count its cells. Link and
# timing are skipped while the result is newer than every netlist it read.
UNIT_RESULT   = $(call UNIT_DIR,$(UNIT_BUILD))/$(UNIT_MODULE).json
UNIT_CURRENT  = test -f $(UNIT_RESULT) && test -z "$$(find $(foreach module,$(call UNIT_TREE,$(UNIT_MODULE)),\
                $(call UNIT_NETLIST,$(UNIT_BUILD),$(module))) -newer $(UNIT_RESULT) 2>&1)"

$(UNIT_UNIT_TARGETS): synth-unit-%: syn-flow-home
	@mkdir -p $(call UNIT_DIR,$(UNIT_BUILD))
	@$(UNIT_CURRENT) || rm -f $(UNIT_RESULT)
	test -f $(UNIT_RESULT) || $(SYN_FLOW) $(call UNIT_LINK_VARS,$(UNIT_BUILD),$(UNIT_MODULE)) synth
	test -f $(UNIT_RESULT) || echo '$(call UNIT_STA,$(UNIT_MODULE)) $(SYN_COUNT) exit' | \
	  $(UNIT_TIME) $(SYN_FLOW) $(call UNIT_LINK_VARS,$(UNIT_BUILD),$(UNIT_MODULE)) GUI_TIMING=1 open_synth \
	  > $(call UNIT_DIR,$(UNIT_BUILD))/$(UNIT_MODULE)_sta.log 2>&1
	$(SYN_REPORT) unit --top $(UNIT_MODULE) --build $(UNIT_BUILD) $(call UNIT_WHOLE,$(UNIT_MODULE)) \
	  --modules $(call UNIT_TREE,$(UNIT_MODULE)) \
	  --logs $(foreach module,$(call UNIT_TREE,$(UNIT_MODULE)),\
	           $(call SYN_WORK,logs,$(call UNIT_NICK,$(module)),$(UNIT_BUILD)_units)) \
	  --link-logs $(call SYN_WORK,logs,$(call UNIT_NICK,$(UNIT_MODULE)),$(UNIT_BUILD)_linked) \
	  --sta $(call UNIT_DIR,$(UNIT_BUILD))/$(UNIT_MODULE)_sta.log \
	  --out $(UNIT_RESULT) \
	  > $(call UNIT_DIR,$(UNIT_BUILD))/$(UNIT_MODULE).txt; \
	  status=$$?; cat $(call UNIT_DIR,$(UNIT_BUILD))/$(UNIT_MODULE).txt; exit $$status

define UNIT_SYN_RULES
synth-unit-$(1)-$(2): $(addprefix synth-net-$(1)-,$(call UNIT_TREE,$(2)))
endef
$(foreach build,$(UNIT_SYN_BUILDS),$(foreach unit,$(UNIT_SYN_UNITS) lnt_prach_top,\
  $(eval $(call UNIT_SYN_RULES,$(build),$(unit)))))

# ----------------------------------------------------------------------------
# Layout of the small build, unit by unit
# ----------------------------------------------------------------------------

PNR_TARGETS := $(addprefix pnr-,$(PNR_UNITS) $(PNR_SPLIT))
PNR_UNIT_VARS = LNT_BUILD=$(PNR_BUILD) LNT_TOP=$(or $(PNR_TOP_$(1)),$(1)) LNT_UNIT_NAME=$(1) \
                LNT_UNIT_DEPS="$(PNR_DEPS_$(1))" LNT_UNIT_PARAMS="$(PNR_PARAMS_$(1))"

.PHONY: $(PNR_TARGETS)

# Every unit is attempted, and pnr fails at the end if one of them failed
pnr: syn-flow-home
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: FAIL ($$failed )"; exit 1; fi; \
	echo "pnr: PASS ($(words $(PNR_UNITS)) units)"

$(PNR_TARGETS): pnr-%: syn-flow-home | $(SYN_DIR)
	$(SYN_FLOW) $(call PNR_UNIT_VARS,$*) finish
	echo '$(call SYN_STA,1) $(SYN_UNROUTED) exit' | \
	  $(SYN_FLOW) $(call PNR_UNIT_VARS,$*) GUI_TIMING=1 open_final > $(SYN_DIR)/pnr_$*_sta.log 2>&1
	$(SYN_REPORT) pnr --top $* --build $(PNR_BUILD) \
	  --route-metrics $(call SYN_WORK,logs,$*,$(PNR_BUILD))/5_2_route.json \
	  --final-metrics $(call SYN_WORK,logs,$*,$(PNR_BUILD))/6_report.json \
	  --sta $(SYN_DIR)/pnr_$*_sta.log > $(SYN_DIR)/pnr_$*.txt; \
	  status=$$?; cat $(SYN_DIR)/pnr_$*.txt; exit $$status

# A unit synthesized alone and timed with its port budget, without layout
PNR_SYNTH_TARGETS := $(addprefix pnr-synth-,$(PNR_UNITS) $(PNR_SPLIT))

.PHONY: $(PNR_SYNTH_TARGETS)

$(PNR_SYNTH_TARGETS): pnr-synth-%: syn-flow-home | $(SYN_DIR)
	$(SYN_FLOW) $(call PNR_UNIT_VARS,$*) synth
	echo '$(call SYN_STA,0) $(SYN_COUNT) exit' | \
	  $(SYN_FLOW) $(call PNR_UNIT_VARS,$*) GUI_TIMING=1 open_synth > $(SYN_DIR)/pnr_synth_$*_sta.log 2>&1
	$(SYN_REPORT) synth --top $* --build $(PNR_BUILD) --logs $(call SYN_WORK,logs,$*,$(PNR_BUILD)) \
	  --sta $(SYN_DIR)/pnr_synth_$*_sta.log > $(SYN_DIR)/pnr_synth_$*.txt; \
	  status=$$?; cat $(SYN_DIR)/pnr_synth_$*.txt; exit $$status

# ----------------------------------------------------------------------------
# Port budgets from the full-design timing
# ----------------------------------------------------------------------------

# Some units and blocks have port paths that need more than 40% of the period
# (from an input to an output, or through long logic next to a port), so they
# are laid out with one budget per port instead of the flat 40%. make budget reads
# the netlist of make synth-small with its hierarchy and prints arrival and
# slack at the cells beyond every pin of the instances below, at one load
# inside the instance for an input and at every load outside it for an
# output. The report turns them into syn/budget/<unit>.sdc, which are
# committed, and a unit with several instances takes the worst of them.
BUDGET_BLOCKS := lnt_occ_buf       u_occ_buf \
                 lnt_desc_q        u_desc_q \
                 lnt_ingress       u_ingress \
                 lnt_rpt           u_rpt \
                 lnt_seq           u_seq \
                 lnt_white_out     u_white/u_out \
                 lnt_ifft_sdf      u_ifft/gen_sdf?7?.u_sdf \
                 lnt_ifft_sdf_even u_ifft/gen_sdf?6?.u_sdf \
                 lnt_det_scan      u_det/u_scan \
                 lnt_det_rscan     u_det/u_rscan \
                 lnt_beam_weights  u_beam/u_weights
BUDGET_UNITS  := $(foreach i,1 3 5 7 9 11 13 15 17 19 21,$(word $(i),$(BUDGET_BLOCKS)))
BUDGET_TIMES  := arrival_max_rise arrival_max_fall slack_max_rise slack_max_fall \
                 arrival_min_rise arrival_min_fall slack_min_rise slack_min_fall

# The connected pins of a boundary pin span its whole net through the
# hierarchy, so a net that enters an instance on two pins is seen from both.
# Recovery and removal checks are off as in the synthesis query.
BUDGET_QUERY = \
  set sta_recovery_removal_checks_enabled 0; \
  sta::find_requireds; \
  puts "LNT_PERIOD [get_property [get_clocks clk_i] period]"; \
  foreach {unit pattern} {$(BUDGET_BLOCKS)} { \
    set cells [get_cells -quiet $$pattern]; \
    puts "LNT_BLOCK $$unit [llength $$cells]"; \
    foreach cell $$cells { \
      set prefix "[get_full_name $$cell]/"; \
      foreach pin [get_pins -of_objects $$cell] { \
        set inward [expr {[get_property $$pin direction] eq "input"}]; \
        puts "LNT_PORT $$unit [get_full_name $$pin] [get_property $$pin direction]"; \
        set leaves [$$pin connected_pin_iterator]; \
        while {[$$leaves has_next]} { \
          set leaf [$$leaves next]; \
          set inside [expr {[string first $$prefix [get_full_name $$leaf]] == 0}]; \
          if {![$$leaf is_load] || $$inside != $$inward} { continue }; \
          if {![$$leaf is_leaf] && ![$$leaf is_top_level_port]} { continue }; \
          set times {}; \
          foreach name {$(BUDGET_TIMES)} { lappend times [get_property $$leaf $$name] }; \
          puts "LNT_PIN $$unit [get_full_name $$pin] [get_property $$pin direction] $$times"; \
          if {$$inward} { break } \
        }; \
        $$leaves finish \
      } \
    } \
  };

.PHONY: budget

budget: $(GLS_NETLIST) | $(SYN_DIR)
	@git diff --quiet HEAD -- rtl || { echo "budget: rtl/ has uncommitted changes"; exit 1; }
	@test -z "$$(find rtl -newer $(GLS_NETLIST) -name '*.sv')" || \
	  { echo "budget: rtl/ is newer than the netlist, run make synth-small first"; exit 1; }
	echo '$(BUDGET_QUERY) exit' | $(SYN_FLOW) LNT_BUILD=small OPENROAD_HIERARCHICAL=1 \
	  GUI_TIMING=1 open_1_2_yosys.v > $(SYN_DIR)/budget_sta.log 2>&1
	mkdir -p syn/budget
	$(SYN_REPORT) budget --top $(TOP) --build small --sta $(SYN_DIR)/budget_sta.log \
	  --out-dir syn/budget --commit $$(git log -1 --format=%h -- rtl) $(BUDGET_UNITS)

# ----------------------------------------------------------------------------
# Gate-level simulation of the small build
# ----------------------------------------------------------------------------

# The netlist of make synth-small is simulated with the platform cell models
# and the own macro and clock gate models of dv/asap7. A copy of the netlist
# gets back the top-level parameters and the domain enable vector that the
# testbench reads, with short local names. Merged copies of the platform cell
# files leave out the cells that have a model of the project.
GLS_DIR      := $(BUILD_DIR)/gls
GLS_NETLIST  := $(call SYN_WORK,results,lnt_prach,small)/1_2_yosys.v
GLS_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_MODELS   := $(GLS_DIR)/asap7_cells.v $(GLS_CELL_DIR)/empty.v $(wildcard dv/asap7/*.sv)
GLS_SOURCES   = $(GLS_DIR)/lnt_prach_small.v $(GLS_MODELS)
GLS_FLOPS    := dv/gls/DFFHQx4_ASAP7_75t_R.sv dv/gls/DFFASRHQNx1_ASAP7_75t_R.sv
GLS_VL_MODELS = $(GLS_DIR)/asap7_cells_vl.v $(GLS_CELL_DIR)/empty.v $(wildcard dv/asap7/*.sv) $(GLS_FLOPS)
GLS_SMOKE_TB := dv/tb/tb_lnt_prach.sv dv/tb/tb_ru_source.sv dv/tb/tb_axi_mem.sv
GLS_WAIVERS  := -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN -Wno-UNOPTFLAT -Wno-SPECIFYIGN
GLS_JOBS     ?= 2

# Verilator cannot build the whole netlist in one model within 6 GB, so each
# large unit becomes a library of its own (--lib-create) and the top model
# links them. The C++ code is compiled without optimization, which is three
# times faster to build. Verilator builds the sequential UDPs of the platform
# flop models as blocking assignments, which race between the gated clock
# domains, so the Verilator runs take the flop models of dv/gls instead.
GLS_UNITS    := lnt_chol lnt_comb lnt_corr lnt_cov lnt_desc_q lnt_det lnt_ifft_sdf \
                lnt_ingress lnt_occ_buf lnt_rpt lnt_seq lnt_white_lane lnt_white_out
GLS_VERILATE := verilator --x-initial unique --x-assign unique $(GLS_WAIVERS) \
                -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
GLS_LIBS      = $(basename $(notdir $(filter-out %/top.v,$(wildcard $(GLS_DIR)/units/*.v))))

.PHONY: gls gls-smoke gls-reset

gls: gls-smoke gls-reset

$(GLS_DIR)/lnt_prach_small.v: $(GLS_NETLIST) dv/gls/lnt_gls_netlist.py | $(GLS_DIR)
	python3 dv/gls/lnt_gls_netlist.py $< $@ --param NUM_STREAMS=4 --param AXI_ADDR_W=40 --param NUM_CONTEXTS=4 \
	  --vector dom_en $(addprefix --unit ,$(GLS_UNITS)) --split $(GLS_DIR)/units

GLS_CELL_COPY = awk -v own="$(basename $(notdir $(1)))" 'BEGIN { split(own, names, " "); \
	  for (i in names) skipped[names[i]] = 1 } /^module / { skip = ($$2 in skipped) } \
	  !skip { print } /^endmodule/ { skip = 0 }' $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*_RVT_*.v) > $@

$(GLS_DIR)/asap7_cells.v: | syn-flow-home $(GLS_DIR)
	$(call GLS_CELL_COPY,dv/asap7/ICGx1_ASAP7_75t_R.sv)

$(GLS_DIR)/asap7_cells_vl.v: | syn-flow-home $(GLS_DIR)
	$(call GLS_CELL_COPY,dv/asap7/ICGx1_ASAP7_75t_R.sv $(GLS_FLOPS))

$(GLS_NETLIST):
	@echo "no netlist of the small build, run make synth-small first"; exit 1

# one library per unit
$(GLS_DIR)/lib/%.built: $(GLS_DIR)/units/%.v $(GLS_VL_MODELS) | $(GLS_DIR)/lib
	$(GLS_VERILATE) --cc --build -j 1 --lib-create $* --top-module $* -Mdir $(GLS_DIR)/lib/$* \
	  $< $(GLS_VL_MODELS) > $(GLS_DIR)/lib/$*.log 2>&1 || { tail -20 $(GLS_DIR)/lib/$*.log; exit 1; }
	touch $@

# top_smoke_small on the netlist, built as dv/run_tests.py builds it
$(GLS_DIR)/smoke/sim: $(GLS_LIBS:%=$(GLS_DIR)/lib/%.built) $(GLS_DIR)/units/top.v $(GLS_VL_MODELS) \
                      $(GLS_SMOKE_TB)
	$(GLS_VERILATE) --binary --timing --assert -j $(GLS_JOBS) -Irtl -DLNT_NETLIST --top-module tb_lnt_prach \
	  -Mdir $(@D) -o sim -GNUM_STREAMS=4 $(GLS_SMOKE_TB) $(GLS_DIR)/units/top.v $(GLS_VL_MODELS) \
	  $(foreach lib,$(GLS_LIBS),$(GLS_DIR)/lib/$(lib)/$(lib).sv $(abspath $(GLS_DIR)/lib/$(lib)/lib$(lib).a)) \
	  > $(GLS_DIR)/smoke_build.log 2>&1 || { tail -20 $(GLS_DIR)/smoke_build.log; exit 1; }

# The libraries are listed only once the netlist is split, hence the second make
gls-smoke: $(GLS_DIR)/lnt_prach_small.v $(GLS_DIR)/asap7_cells_vl.v
	$(MAKE) --no-print-directory -j $(GLS_JOBS) $(GLS_DIR)/smoke/sim
	$(GLS_DIR)/smoke/sim +verilator+rand+reset+2 +test_name=top_smoke_small \
	  +test_dir=$(GLS_DIR)/smoke_run +case=smoke > $(GLS_DIR)/smoke.log 2>&1; \
	  status=$$?; tail -5 $(GLS_DIR)/smoke.log; \
	  test $$status -eq 0 && grep -q '^PASS top_smoke_small$$' $(GLS_DIR)/smoke.log && \
	  ! grep -q '%Error\|%Fatal' $(GLS_DIR)/smoke.log
	@echo "gls-smoke: PASS (top_smoke_small on the small netlist)"

# Icarus keeps every flop at X until its reset or data sets it. Its
# elaboration of the netlist peaks at about 9.3 GB.
gls-reset: $(GLS_DIR)/lnt_prach_small.v $(GLS_DIR)/asap7_cells.v
	iverilog -g2012 -o $(GLS_DIR)/reset.vvp -s tb_lnt_gls_reset \
	  dv/gls/tb_lnt_gls_reset.sv $(GLS_SOURCES) > $(GLS_DIR)/reset_build.log 2>&1 || \
	  { tail -20 $(GLS_DIR)/reset_build.log; exit 1; }
	vvp -n $(GLS_DIR)/reset.vvp > $(GLS_DIR)/reset.log 2>&1; status=$$?; tail -3 $(GLS_DIR)/reset.log; \
	  test $$status -eq 0 && grep -q '^PASS gls_reset_small$$' $(GLS_DIR)/reset.log
	@echo "gls-reset: PASS (control outputs known after reset from X)"

$(GLS_DIR) $(GLS_DIR)/lib:
	mkdir -p $@

# ----------------------------------------------------------------------------
# Flip-flop counts for the power measurement
# ----------------------------------------------------------------------------

# Each build is elaborated with the ASAP7 wrappers, so arrays above 4,096 bits
# become macros and smaller ones flops, as in synthesis. Flops are counted per
# instance and traced to their clock gate.
FFS_LIBS = $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/, \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib fakeram_256x128.lib fakeregfile_128x64.lib \
  fakeregfile_64x64.lib fakeregfile_32x46.lib)

FFS_SCRIPT = \
  read_liberty -lib $(FFS_LIBS); \
  read_slang -DLNT_ASAP7 -DSYNTHESIS --keep-hierarchy -f $(FILELIST_$*) --top $(TOP) \
    -G NUM_STREAMS=$(STREAMS_$*); \
  hierarchy -check -top $(TOP); \
  proc; \
  opt -purge; \
  memory; \
  opt -purge; \
  write_json $(SYN_DIR)/ffs_$*_yosys.json

FFS_TARGETS := $(addprefix power-ffs-,$(BUILDS))

.PHONY: $(FFS_TARGETS)

power-ffs: $(FFS_TARGETS)

$(FFS_TARGETS): power-ffs-%: syn-flow-home | $(SYN_DIR)
	TMPDIR=/tmp yosys -q -l $(SYN_DIR)/ffs_$*.log -p '$(FFS_SCRIPT)'
	$(SYN_REPORT) ffs --top $(TOP) --build $* \
	  --json $(SYN_DIR)/ffs_$*_yosys.json --out $(SYN_DIR)/ffs_$*.json

$(SYN_DIR):
	mkdir -p $@

# ============================================================================
# Mutation testing
# ============================================================================

# Runs the rows of dv/mutants/mutants.tsv whose unit is marked ci in
# dv/mutants/units.tsv, each on its own copy of the tree under build/mutants
.PHONY: mutants

mutants:
	python3 dv/mutants/run.py --ci

# ============================================================================
# Coverage
# ============================================================================

# The goals are 90% of lines and of branches in every RTL file, every
# LNT_COVER point hit and a reason for every exclusion in
# dv/coverage_exclusions.txt. Verilator counts lines inside procedural blocks
# only. A run restricted by TESTS reports without judging the goals.
# coverage-report reads the data of the last run again.
.PHONY: coverage coverage-report

coverage:
	python3 dv/coverage.py --jobs $(JOBS) --filter '$(TESTS)'

coverage-report:
	python3 dv/coverage.py --no-run

# ============================================================================
# Formal proofs
# ============================================================================

# Every .sby file in dv/formal is one proof, run in its own folder. A proof
# passes only when sby reports PASS, so a timeout or an undecided result fails
# the target. Each harness is then simulated with Verilator, where the same
# properties run as concurrent assertions against random stimulus. A file
# named a+b proves the properties of a and b in one run, because they share
# the harness, its parameters and the depth and would unroll it twice.
FORMAL_DIR    := $(BUILD_DIR)/formal
FORMAL_ALL    := $(basename $(notdir $(wildcard dv/formal/*.sby)))

# The sequencer proofs with context resets and the detector's drop strobe
# take up to an hour each at queue depth 2 and longer at depth 3, so make
# formal-resets runs them outside CI, and make formal runs the same harness
# with resets off. Its queue-depth-3 pair takes 15 to 35 minutes each, which
# two cores cannot fit beside the rest of CI, so make formal-deep runs it.
FORMAL_RESETS := $(filter seq_rpt_reset_%,$(FORMAL_ALL))
FORMAL_DEEP   := seq_rpt_abort_d3 seq_rpt_order_d3
FORMAL_PROOFS := $(filter-out $(FORMAL_RESETS) $(FORMAL_DEEP),$(FORMAL_ALL))

# The longest proofs start first so that no job slot is left with one of them
# at the end. Proofs not named here follow in name order.
FORMAL_LONG   := rpt_order_wrap+rpt_commit_wrap+rpt_ring_wrap rpt_ctx_progress \
                 rpt_order+rpt_commit+rpt_ring rpt_ctx_reset seq_rpt_order_d2 \
                 rpt_ctx_order rpt_progress seq_rpt_abort_d2 desc_q \
                 plan_chan_drain plan_chan_drop shift_plan_items plan_chan_owner
FORMAL_ORDER  := $(filter $(FORMAL_PROOFS),$(FORMAL_LONG)) $(filter-out $(FORMAL_LONG),$(FORMAL_PROOFS))
FORMAL_SIMS   := lnt_fifo lnt_occ_buf lnt_rpt lnt_rpt_ctx lnt_desc_q lnt_seq_rpt lnt_shift_plan \
                 lnt_plan_chan lnt_plan_chan_drop
# Runs that fail on a known defect of the design. They run and print their
# result as KNOWN_FAIL, and formal fails if one of them passes or errs.
FORMAL_KNOWN_FAIL :=
FORMAL_FLAGS  := --binary --timing --assert -Wno-fatal -j 2 -Irtl -Idv/formal

FORMAL_SRC_lnt_fifo    := rtl/lnt_fifo.sv
FORMAL_SRC_lnt_occ_buf := rtl/lnt_prach_pkg.sv rtl/lnt_ram_sp.sv rtl/lnt_occ_buf.sv
FORMAL_SRC_lnt_rpt     := rtl/lnt_prach_pkg.sv rtl/lnt_fifo.sv rtl/lnt_ram_1r1w.sv \
                          rtl/lnt_rpt_wdata.sv rtl/lnt_rpt_store.sv rtl/lnt_rpt.sv \
                          dv/formal/fv_lnt_wr_mem.sv
FORMAL_SRC_lnt_rpt_ctx := $(FORMAL_SRC_lnt_rpt)
FORMAL_SRC_lnt_desc_q  := rtl/lnt_prach_pkg.sv rtl/lnt_ram_1r1w.sv rtl/lnt_desc_q.sv
FORMAL_SRC_lnt_seq_rpt := rtl/lnt_prach_pkg.sv rtl/lnt_fifo.sv rtl/lnt_ram_1r1w.sv \
                          rtl/lnt_seq_xf_pad.sv rtl/lnt_seq_pair.sv rtl/lnt_seq_job.sv rtl/lnt_seq.sv \
                          rtl/lnt_rpt_wdata.sv rtl/lnt_rpt_store.sv rtl/lnt_rpt.sv \
                          dv/formal/fv_lnt_wr_mem.sv
FORMAL_SRC_lnt_shift_plan := rtl/lnt_prach_pkg.sv rtl/lnt_zc_pkg.sv rtl/lnt_shift_plan.sv
FORMAL_SRC_lnt_plan_chan  := rtl/lnt_prach_pkg.sv rtl/lnt_det_plan.sv
FORMAL_SRC_lnt_plan_chan_drop := $(FORMAL_SRC_lnt_plan_chan) dv/formal/tb_fv_lnt_plan_chan.sv
# A harness simulated with another testbench names its own
FORMAL_FV_lnt_plan_chan_drop := dv/formal/fv_lnt_plan_chan.sv

FORMAL_PROOF_TARGETS := $(addprefix formal-proof-,$(FORMAL_ORDER) $(FORMAL_RESETS) $(FORMAL_DEEP))
FORMAL_SIM_TARGETS   := $(addprefix formal-sim-,$(FORMAL_SIMS))

.PHONY: formal formal-resets formal-deep $(FORMAL_PROOF_TARGETS) $(FORMAL_SIM_TARGETS)

# ----------------------------------------------------------------------------
# Proofs and harness simulations
# ----------------------------------------------------------------------------

# The result line of each run is written to a .result file, and formal fails
# at the end if any line is not a pass
formal: | $(FORMAL_DIR)
	@rm -f $(FORMAL_DIR)/*.result
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix formal-proof-,$(FORMAL_ORDER)) \
	  $(FORMAL_SIM_TARGETS) > $(FORMAL_DIR)/formal.log 2>&1; true
	@for run in $(FORMAL_PROOFS) $(addprefix sim_,$(FORMAL_SIMS)); do \
	  line=$$(cat $(FORMAL_DIR)/$$run.result 2>/dev/null || echo "formal $$run: FAIL (no result)"); \
	  case " $(FORMAL_KNOWN_FAIL) " in \
	    *" $$run "*) echo "$$line" | sed 's/: FAIL (/: KNOWN_FAIL (/; s/: PASS (/: XPASS (/' ;; \
	    *) echo "$$line" ;; \
	  esac; \
	done | tee $(FORMAL_DIR)/summary.txt
	@! grep -qv ': PASS \|: KNOWN_FAIL (' $(FORMAL_DIR)/summary.txt

# Proof sets outside CI
FORMAL_SET_resets := $(FORMAL_RESETS)
FORMAL_SET_deep   := $(FORMAL_DEEP)

formal-resets formal-deep: formal-%: | $(FORMAL_DIR)
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix formal-proof-,$(FORMAL_SET_$*)) \
	  > $(FORMAL_DIR)/$*.log 2>&1; true
	@for run in $(FORMAL_SET_$*); do \
	  cat $(FORMAL_DIR)/$$run.result 2>/dev/null || echo "formal $$run: FAIL (no result)"; \
	done | tee $(FORMAL_DIR)/$*.txt
	@! grep -qv ': PASS ' $(FORMAL_DIR)/$*.txt

# A bounded proof states its depth, and a pdr or induction proof is unbounded
$(FORMAL_PROOF_TARGETS): formal-proof-%: | $(FORMAL_DIR)
	@sby_file=dv/formal/$*.sby; \
	engine=$$(awk '/^\[engines\]/ {getline; print; exit}' $$sby_file); \
	mode=$$(awk '$$1 == "mode" {print $$2; exit}' $$sby_file); \
	depth=$$(awk '$$1 == "depth" {print $$2; exit}' $$sby_file); \
	if [ "$$mode" = bmc ]; then bound="bounded, depth $$depth"; else bound="unbounded"; fi; \
	sby -f -d $(FORMAL_DIR)/$* $$sby_file > $(FORMAL_DIR)/$*.log 2>&1; \
	status=$$(awk '{print $$1; exit}' $(FORMAL_DIR)/$*/status 2>/dev/null); \
	seconds=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $(FORMAL_DIR)/$*.log); \
	echo "formal $*: $${status:-ERROR} ($$engine, $$bound, $${seconds:-?} s)" \
	  > $(FORMAL_DIR)/$*.result; \
	test "$$status" = PASS

$(FORMAL_SIM_TARGETS): formal-sim-%: | $(FORMAL_DIR)
	@verilator $(FORMAL_FLAGS) --top-module tb_fv_$* -Mdir $(FORMAL_DIR)/sim_$* -o tb \
	  $(FORMAL_SRC_$*) $(or $(FORMAL_FV_$*),dv/formal/fv_$*.sv) dv/formal/tb_fv_$*.sv \
	  > $(FORMAL_DIR)/sim_$*.log 2>&1 \
	  && $(FORMAL_DIR)/sim_$*/tb >> $(FORMAL_DIR)/sim_$*.log 2>&1; \
	if grep -q "^PASS tb_fv_$*" $(FORMAL_DIR)/sim_$*.log && ! grep -q "%Error" $(FORMAL_DIR)/sim_$*.log; \
	then result=PASS; else result=FAIL; fi; \
	echo "formal sim_$*: $$result (Verilator, concurrent assertions of $(basename $(notdir $(or $(FORMAL_FV_$*),fv_$*))))" \
	  > $(FORMAL_DIR)/sim_$*.result; \
	test $$result = PASS

$(FORMAL_DIR):
	mkdir -p $@
