# Mangawhai-FEC build and test

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include tools/gate.mk
include tools/equiv.mk

ROOT         ?= .
BUILD        ?= build
SEED         ?= 1
VARIANT      ?= soft
TEST_TIMEOUT ?= 900
JOBS         ?= 2

TOP       := mgw_top
LINT_TOP  := mgw_rx
VARIANTS  := soft hard
PARAMS_soft := HARD=0
PARAMS_hard := HARD=1
MODEL_C   := $(filter-out %/ber.c %/ber_dm.c,$(wildcard dv/model/*.c))
LINT_VLT  := lint/verilator.vlt
BUILD_DIR := $(abspath $(BUILD))

.PHONY: all lint test elab formal mutants mutants-aim mutants-draw mutants-reline ber clean top model-check
.PHONY: $(addprefix lint-,$(VARIANTS)) $(addprefix elab-,$(VARIANTS))
.PHONY: synth $(addprefix synth-,$(VARIANTS))

all: lint test elab

# Lint each shipped build with both readers, from the receive top that holds the whole design
# Both builds run side by side, in about 4 GB each.
lint:
	@$(MAKE) --no-print-directory -k -j2 $(addprefix lint-,$(VARIANTS))

$(addprefix lint-,$(VARIANTS)): lint-%:
	@mkdir -p $(BUILD_DIR)/lint-$*
	@echo "lint $* build"
	verilator --lint-only -Wall --top-module $(LINT_TOP) -G$(PARAMS_$*) \
	  --Mdir $(BUILD_DIR)/lint-$* $(LINT_VLT) -f rtl/$*.f
	slang --quiet --std 1364-2005 -Werror --top $(LINT_TOP) -G $(PARAMS_$*) -f rtl/$*.f
	@echo "PASS lint-$*"

# Read each build as synthesis does, both side by side
elab:
	@$(MAKE) --no-print-directory -k -j2 $(addprefix elab-,$(VARIANTS))

$(addprefix elab-,$(VARIANTS)): elab-%:
	@echo "elab $* build"
	$(call elab_cmd,rtl/$*.f,$(LINT_TOP),$(PARAMS_$*))
	@echo "PASS elab-$*"

# Slow-corner cells and macros of the ASAP7 platform, as its own flow uses them
PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYNTH_VT     ?= RVT
SYNTH_SDC    := syn/constraints.sdc
SYNTH_CELLS  := AO_$(SYNTH_VT)_SS_nldm_211120.lib.gz INVBUF_$(SYNTH_VT)_SS_nldm_220122.lib.gz \
                OA_$(SYNTH_VT)_SS_nldm_211120.lib.gz SEQ_$(SYNTH_VT)_SS_nldm_220123.lib \
                SIMPLE_$(SYNTH_VT)_SS_nldm_211120.lib.gz
SYNTH_MACROS := fakeram7_64x256
SYNTH_LIBS   := $(addprefix $(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_,$(SYNTH_CELLS)) \
                $(foreach m,$(SYNTH_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
SYNTH_LEFS   := $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef \
                $(PLATFORM_DIR)/lef/asap7sc7p5t_28_$(patsubst %VT,%,$(SYNTH_VT))_1x_220121a.lef \
                $(foreach m,$(SYNTH_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Refuse a flop array that the RAM wrapper should have put in macros
SYNTH_MEMORY_MAX_BITS ?= 4096

# Clock period of make synth in ps, 533 MHz by default
SYNTH_PERIOD ?= 1876

# Synthesize and time the full-size design: make synth runs the decoder top and the whole
# demapper in both builds, one after another, and fails if any of them fails.
SYNTH_ALL := $(addprefix synth-,$(VARIANTS)) $(addprefix synth-demap-,$(VARIANTS))

synth:
	@passed=0; failed=0; for target in $(SYNTH_ALL); do \
	  if $(MAKE) --no-print-directory $$target; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); echo "FAIL $$target"; fi; done; \
	  echo "synth: $$passed passed, $$failed failed"; test $$failed -eq 0

# Synthesize and time one build of the decoder top: make synth-soft or make synth-hard
# SYNTH_LIST replaces the build's file list, for example to time one unit on its own.
# SYNTH_PERIOD reaches the constraints as CLOCK_PERIOD, as PNR_PERIOD does for the layout.
# The run fails on a negative worst netlist slack, or on a slack report that is missing or unparsed.

$(addprefix synth-,$(VARIANTS)): export CLOCK_PERIOD := $(SYNTH_PERIOD)
$(addprefix synth-,$(VARIANTS)): synth-%:
	@test -d "$(PLATFORM_DIR)" || { echo "FAIL synth-$* (no platform at PLATFORM_DIR)"; exit 1; }
	@case '$(SYNTH_PERIOD)' in ''|*[!0-9.]*|*.*.*|.*|*.) \
	  echo "FAIL synth-$* (SYNTH_PERIOD '$(SYNTH_PERIOD)' is not a period in ps)"; exit 1 ;; esac
	@mkdir -p $(BUILD_DIR)/synth-$*
	@rm -f $(BUILD_DIR)/synth-$*/slack.txt
	@echo "synth $* build at $(SYNTH_PERIOD) ps"
	@$(call synth_cmd,$(or $(SYNTH_LIST),rtl/$*.f),$(or $(SYNTH_TOP),$(TOP)),$(PARAMS_$*),MGW_SYNTH_MACROS,$(BUILD_DIR)/synth-$*)
	@python3 scripts/synth_slack.py $(BUILD_DIR)/synth-$*/slack.txt --name synth-$*

# Synthesize and time the whole demapper: make synth-demap (soft) or make synth-demap-hard
# The cells are grouped by instance, so the report gives the cells of each of the 96 symbol units
# and of the slices. It fails on a unit over DEMAP_UNIT_CELLS, a negative netlist slack or a
# failing endpoint, or a slack report that is missing or unparsed. The worst paths from and to
# the table copies are in focus_from.txt and focus_to.txt.
DEMAP_TOP         := mgw_demap
DEMAP_UNITS       := 96
DEMAP_UNIT_CELLS  := 30000
DEMAP_UNIT        := u_sym
DEMAP_SLICE       := u_slice
DEMAP_TABLE_CELLS := *u_table*_reg*

.PHONY: synth-demap $(addprefix synth-demap-,$(VARIANTS))

synth-demap: synth-demap-soft

$(addprefix synth-demap-,$(VARIANTS)): export CLOCK_PERIOD := $(SYNTH_PERIOD)
$(addprefix synth-demap-,$(VARIANTS)): export SYNTH_BY_MODULE := 1
$(addprefix synth-demap-,$(VARIANTS)): export SYNTH_FOCUS := $(DEMAP_TABLE_CELLS)
$(addprefix synth-demap-,$(VARIANTS)): synth-demap-%:
	@test -d "$(PLATFORM_DIR)" || { echo "FAIL synth-demap-$* (no platform at PLATFORM_DIR)"; exit 1; }
	@mkdir -p $(BUILD_DIR)/synth-demap-$*
	@rm -f $(BUILD_DIR)/synth-demap-$*/slack.txt $(BUILD_DIR)/synth-demap-$*/results.txt
	@echo "synth demapper, $* build, at $(SYNTH_PERIOD) ps"
	@$(call synth_cmd,$(or $(SYNTH_LIST),rtl/$*.f),$(DEMAP_TOP),$(PARAMS_$*),MGW_SYNTH_MACROS,$(BUILD_DIR)/synth-demap-$*)
	@python3 scripts/synth_units.py $(BUILD_DIR)/synth-demap-$*/$(DEMAP_TOP).v \
	  --results $(BUILD_DIR)/synth-demap-$*/results.txt --unit $(DEMAP_UNIT) --group $(DEMAP_SLICE) \
	  --units $(DEMAP_UNITS) --max-unit-cells $(DEMAP_UNIT_CELLS) > $(BUILD_DIR)/synth-demap-$*/units.txt; \
	  status=$$?; cat $(BUILD_DIR)/synth-demap-$*/units.txt; \
	  if [ $$status -ne 0 ]; then echo "FAIL synth-demap-$*"; exit 1; fi
	@python3 scripts/synth_slack.py $(BUILD_DIR)/synth-demap-$*/slack.txt --name synth-demap-$* \
	  || { echo "FAIL synth-demap-$*"; exit 1; }

# Gate-level runs of the synthesized netlists: make gate (soft) or make gate-hard
# Each build leaves reset from x with known control outputs, then runs its smoke test in each of
# the four-iteration, six-iteration and staircase modes.
# GATE_NETLIST replaces the netlist of synth-<build>.
GATE_CELLS   = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
               $(PLATFORM_DIR)/verilog/stdcell/empty.v
GATE_MODELS  := dv/models/fakeram7_64x256.v
GATE_TEST_soft := smoke
GATE_TEST_hard := hard_smoke
GATE_TEST_6  := mode6_smoke
GATE_TEST_SC := sc_smoke
GATE_SEED    ?= 1
GATE_SEED_SC_soft ?= 2001
GATE_SEED_SC_hard ?= 2002
GATE_TIMEOUT ?= 7200

.PHONY: gate top-macros $(addprefix gate-,$(VARIANTS)) $(addprefix gate-reset-,$(VARIANTS))
.PHONY: $(addprefix gate-smoke-,$(VARIANTS)) $(addprefix gate-smoke6-,$(VARIANTS))
.PHONY: $(addprefix gate-smoke-sc-,$(VARIANTS))
.PHONY: $(addprefix gate-netlist-,$(VARIANTS))

gate: gate-soft

$(addprefix gate-,$(VARIANTS)): gate-%:
	@$(MAKE) --no-print-directory -k gate-reset-$* gate-smoke-$* gate-smoke6-$* gate-smoke-sc-$*

gate_netlist = $(or $(GATE_NETLIST),$(BUILD_DIR)/synth-$(1)/$(TOP).v)

# Copy the netlist, synthesizing the build first if it has none yet
# The bound checkers name RTL modules that the flat netlist lacks, so the testbench list leaves them
# out. The port checkers see only the top's ports and stay.
$(addprefix gate-netlist-,$(VARIANTS)): gate-netlist-%:
	@if [ ! -f "$(call gate_netlist,$*)" ] && [ -z "$(GATE_NETLIST)" ]; then \
	  $(MAKE) --no-print-directory synth-$* BUILD=$(BUILD) || exit 1; fi
	@test -f "$(call gate_netlist,$*)" || { echo "FAIL gate-$* (no netlist at $(call gate_netlist,$*))"; exit 1; }
	@mkdir -p $(BUILD_DIR)/gate-$*
	@sed -e '/^-f rtl\//d' -e '/^dv\/checkers\/mgw_port_chk\.sv$$/b' -e '/^dv\/checkers\//d' dv/tb/tb.f \
	  > $(BUILD_DIR)/gate-$*/tb.f
	@echo "gate $*: netlist $(call gate_netlist,$*)"
	@$(call gate_netlist_cmd,$(call gate_netlist,$*),$(BUILD_DIR)/gate-$*/$(TOP).v,$(if $(filter hard,$*),1,0))

# Leave reset from x with every control output known
$(addprefix gate-reset-,$(VARIANTS)): gate-reset-%: gate-netlist-%
	@echo "gate $*: reset from x"
	@$(CURDIR)/scripts/sim_check.sh gate-reset-$* $(BUILD_DIR)/gate-$*/reset.log $(GATE_TIMEOUT) \
	  $(call gate_sim_cmd,dv/gate/reset.f,tb_reset,$(GATE_SEED),$(BUILD_DIR)/gate-$*/$(TOP).v,$(GATE_CELLS),\
	  $(GATE_MODELS) $(call sim_param,$(PARAMS_$*)))

# Run the build's smoke test on the netlist
$(addprefix gate-smoke-,$(VARIANTS)): gate-smoke-%: gate-netlist-%
	@echo "gate $*: $(GATE_TEST_$*)"
	@$(CURDIR)/scripts/sim_check.sh gate-$(GATE_TEST_$*)-$* $(BUILD_DIR)/gate-$*/$(GATE_TEST_$*).log \
	  $(GATE_TIMEOUT) $(call gate_sim_cmd,$(BUILD_DIR)/gate-$*/tb.f,tb,$(GATE_SEED),$(BUILD_DIR)/gate-$*/$(TOP).v,\
	  $(GATE_CELLS),$(GATE_MODELS) $(MODEL_C) +TEST=$(GATE_TEST_$*) +SEED=$(GATE_SEED) \
	  $(call sim_param,$(PARAMS_$*)))

# Run the six-iteration smoke test on the netlist
$(addprefix gate-smoke6-,$(VARIANTS)): gate-smoke6-%: gate-netlist-%
	@echo "gate $*: $(GATE_TEST_6)"
	@$(CURDIR)/scripts/sim_check.sh gate-$(GATE_TEST_6)-$* $(BUILD_DIR)/gate-$*/$(GATE_TEST_6).log \
	  $(GATE_TIMEOUT) $(call gate_sim_cmd,$(BUILD_DIR)/gate-$*/tb.f,tb,$(GATE_SEED),$(BUILD_DIR)/gate-$*/$(TOP).v,\
	  $(GATE_CELLS),$(GATE_MODELS) $(MODEL_C) +TEST=$(GATE_TEST_6) +SEED=$(GATE_SEED) \
	  $(call sim_param,$(PARAMS_$*)))

# Run the staircase smoke test on the netlist, at its seed of the test list
$(addprefix gate-smoke-sc-,$(VARIANTS)): gate-smoke-sc-%: gate-netlist-%
	@echo "gate $*: $(GATE_TEST_SC)"
	@$(CURDIR)/scripts/sim_check.sh gate-$(GATE_TEST_SC)-$* $(BUILD_DIR)/gate-$*/$(GATE_TEST_SC).log \
	  $(GATE_TIMEOUT) $(call gate_sim_cmd,$(BUILD_DIR)/gate-$*/tb.f,tb,$(GATE_SEED_SC_$*),\
	  $(BUILD_DIR)/gate-$*/$(TOP).v,$(GATE_CELLS),$(GATE_MODELS) $(MODEL_C) +TEST=$(GATE_TEST_SC) \
	  +SEED=$(GATE_SEED_SC_$*) $(call sim_param,$(PARAMS_$*)))

# Gate-level runs of the demapper: make gate-demap (soft) or make gate-demap-hard
# Each build leaves reset from x with known control outputs, then demaps one group and checks
# every LLR against the model. make gate-demap-rtl-<build> runs that bench on the RTL.
# GATE_DEMAP_NETLIST replaces the netlist of synth-demap-<build>.
GATE_DEMAP_SEED ?= 1

.PHONY: gate-demap $(foreach s,gate-demap gate-demap-netlist gate-demap-reset gate-demap-group \
  gate-demap-rtl,$(addprefix $(s)-,$(VARIANTS)))

gate-demap: gate-demap-soft

$(addprefix gate-demap-,$(VARIANTS)): gate-demap-%:
	@$(MAKE) --no-print-directory -k gate-demap-reset-$* gate-demap-group-$*

gate_demap_netlist = $(or $(GATE_DEMAP_NETLIST),$(BUILD_DIR)/synth-demap-$(1)/$(DEMAP_TOP).v)

# Copy the netlist, synthesizing the demapper first if it has none yet
$(addprefix gate-demap-netlist-,$(VARIANTS)): gate-demap-netlist-%:
	@if [ ! -f "$(call gate_demap_netlist,$*)" ] && [ -z "$(GATE_DEMAP_NETLIST)" ]; then \
	  $(MAKE) --no-print-directory synth-demap-$* BUILD=$(BUILD) || exit 1; fi
	@test -f "$(call gate_demap_netlist,$*)" || \
	  { echo "FAIL gate-demap-$* (no netlist at $(call gate_demap_netlist,$*))"; exit 1; }
	@mkdir -p $(BUILD_DIR)/gate-demap-$*
	@echo "gate demapper $*: netlist $(call gate_demap_netlist,$*)"
	@$(call gate_netlist_cmd,$(call gate_demap_netlist,$*),$(BUILD_DIR)/gate-demap-$*/$(DEMAP_TOP).v,$(if \
	  $(filter hard,$*),1,0),$(DEMAP_TOP))

# Leave reset from x with every control output known
$(addprefix gate-demap-reset-,$(VARIANTS)): gate-demap-reset-%: gate-demap-netlist-%
	@echo "gate demapper $*: reset from x"
	@$(CURDIR)/scripts/sim_check.sh gate-demap-reset-$* $(BUILD_DIR)/gate-demap-$*/reset.log $(GATE_TIMEOUT) \
	  $(call gate_sim_cmd,dv/gate/dm_reset.f,tb_dm_reset,$(GATE_DEMAP_SEED),\
	  $(BUILD_DIR)/gate-demap-$*/$(DEMAP_TOP).v,$(GATE_CELLS),$(call sim_param,$(PARAMS_$*)))

# Demap one group on the netlist
$(addprefix gate-demap-group-,$(VARIANTS)): gate-demap-group-%: gate-demap-netlist-%
	@echo "gate demapper $*: one group"
	@$(CURDIR)/scripts/sim_check.sh gate-demap-group-$* $(BUILD_DIR)/gate-demap-$*/group.log $(GATE_TIMEOUT) \
	  $(call gate_sim_cmd,dv/gate/dm_group.f,tb_dm_group,$(GATE_DEMAP_SEED),\
	  $(BUILD_DIR)/gate-demap-$*/$(DEMAP_TOP).v,$(GATE_CELLS),\
	  $(MODEL_C) +SEED=$(GATE_DEMAP_SEED) $(call sim_param,$(PARAMS_$*)))

# Run the group bench on the RTL
$(addprefix gate-demap-rtl-,$(VARIANTS)): gate-demap-rtl-%:
	@$(CURDIR)/scripts/sim_check.sh gate-demap-rtl-$* $(BUILD_DIR)/gate-demap-rtl-$*/group.log $(TEST_TIMEOUT) \
	  $(call sim_cmd,dv/gate/dm_group.f,tb_dm_group,$(GATE_DEMAP_SEED),\
	  -f rtl/$*.f $(MODEL_C) +SEED=$(GATE_DEMAP_SEED) $(call sim_param,$(PARAMS_$*)))

# One top-level test on the RTL with the RAM macros in place of the flop arrays
top-macros:
	@test -n "$(TEST)" || { echo "FAIL top-macros (set TEST=name)"; exit 1; }
	@cd $(ROOT) && $(CURDIR)/scripts/sim_check.sh top-$(TEST)-$(SEED)-$(VARIANT)-macros \
	  $(BUILD_DIR)/top-$(TEST)-$(SEED)-$(VARIANT)-macros/sim.log $(TEST_TIMEOUT) \
	  $(call sim_cmd,dv/tb/tb.f,tb,$(SEED),$(call sim_define,MGW_SYNTH_MACROS) $(GATE_MODELS) $(TOP_ARGS))

# Equivalence of a block's netlist and its RTL
# make equiv-<block> synthesizes the block and proves that netlist. make equiv-routed-<block>
# proves the routed netlist that EQUIV_ROUTED/<block>/block.txt lists, against the RTL it names.
EQUIV_BLOCKS  := mgw_regs mgw_mon mgw_sched mgw_egress mgw_ingress mgw_engine mgw_fbuf mgw_enc \
                 mgw_lane mgw_sabm mgw_bdd mgw_dm_in mgw_dm_out mgw_dm_regs mgw_dm_slice \
                 mgw_fbuf_col mgw_fbuf_lane
EQUIV_ROUTED  ?= $(BUILD_DIR)
EQUIV_COMMIT  ?= $(shell git rev-parse --short HEAD 2>/dev/null)$(if $(shell git status --porcelain rtl 2>/dev/null),+work-tree)
EQUIV_PHYSICAL_CELLS := TAPCELL_ASAP7_75t_R FILLER_ASAP7_75t_R FILLERxp5_ASAP7_75t_R \
  $(foreach n,1 2 4 6 10,DECAPx$(n)_ASAP7_75t_R)

EQUIV_PARAMS_mgw_regs    := HARD=0
EQUIV_PARAMS_mgw_sched   := HARD=0
EQUIV_PARAMS_mgw_egress  := HARD=0
EQUIV_PARAMS_mgw_ingress := HARD=0
EQUIV_PARAMS_mgw_engine  := HARD=0 LANES=4
EQUIV_PARAMS_mgw_fbuf    := HARD=0
EQUIV_PARAMS_mgw_fbuf_col := HARD=0 BANK=0
EQUIV_PARAMS_mgw_fbuf_lane := HARD=0
EQUIV_PARAMS_mgw_lane    := HARD=0
EQUIV_PARAMS_mgw_sabm    := HARD=0
EQUIV_PARAMS_mgw_bdd     := HARD=0
EQUIV_PARAMS_mgw_dm_out  := HARD=0
EQUIV_PARAMS_mgw_dm_regs := HARD=0
EQUIV_PARAMS_mgw_dm_slice := HARD=0 UNITS=4

.PHONY: equiv equiv-results $(addprefix equiv-,$(EQUIV_BLOCKS))

equiv: $(addprefix equiv-,$(EQUIV_BLOCKS))

$(addprefix equiv-,$(EQUIV_BLOCKS)): equiv-%:
	@$(call equiv_cmd,$(BUILD_DIR)/equiv-$*,$(or $(EQUIV_LIST),rtl/soft.f),$*,$(EQUIV_PARAMS_$*),\
	  MGW_SYNTH_MACROS,,synthesized,,$(EQUIV_COMMIT))

# Print every result so far: block, netlist, parameters, cells, verdict, seconds, RTL commit
# The proofs that make pnr runs stay in each block's folder.
equiv-results:
	@cat $(wildcard $(BUILD_DIR)/equiv-*/result.tsv $(BUILD_DIR)/*/equiv-routed-*/result.tsv) /dev/null

equiv_field = $(shell sed -n 's/^$(2) //p' $(EQUIV_ROUTED)/$(1)/block.txt)

equiv-routed-%:
	@test -f $(EQUIV_ROUTED)/$*/block.txt || { echo "FAIL equiv-routed-$* (no $(EQUIV_ROUTED)/$*/block.txt)"; exit 1; }
	@test -f "$(call equiv_field,$*,netlist)" || { echo "FAIL equiv-routed-$* (no routed netlist)"; exit 1; }
	@$(call equiv_cmd,$(BUILD_DIR)/equiv-routed-$*,$(call equiv_field,$*,file_list),$(call equiv_field,$*,top),\
	  $(call equiv_field,$*,parameters),MGW_SYNTH_MACROS,$(call equiv_field,$*,netlist),routed,\
	  $(EQUIV_PHYSICAL_CELLS),$(shell git rev-parse --short $(call equiv_field,$*,rtl_commit)))

# Layout of each unit, soft build unless named
# make pnr runs them all, two at a time, and then the report. make pnr-<block> runs one.
# The 4-lane engine is the engine's reduced size and is laid out whole, and so is one lane.
# The lane's halves, mgw_sabm and mgw_bdd, are also laid out on their own.
# The frame store is laid out as its allocator, one bank column and one lane end in each build,
# and one channel bank and one state bank of the RAM wrapper. The 16 columns and 16 lane ends
# are copies of these and meet only through registered crossings. The hard build's frame store
# is also laid out whole, as the soft one's reduced size.
# Ingress and egress are past 40,000 cells too, but have no reduced size and no sub-units that
# cover them, so they are laid out whole.
# The hard build adds the blocks that differ from the soft build: ingress, engine, lane, frame
# store and the demapper's output stage and slice.
# The demapper is laid out as its input and output stages and register file, whole, and as a
# slice of 4 symbol units with its table copy and clock gate, one of the 24 slices.
# The largest blocks come first, so that they run beside all the others.
PNR_BLOCKS  := mgw_fbuf_hard mgw_engine mgw_ingress mgw_fbuf_col mgw_fbuf_col_hard \
               mgw_dm_slice4 mgw_regs mgw_mon mgw_sched mgw_sabm mgw_bdd mgw_egress mgw_enc \
               mgw_alloc mgw_fbuf_lane mgw_fbuf_lane_hard mgw_ram_ch mgw_ram_st mgw_ingress_hard \
               mgw_sabm_hard mgw_bdd_hard mgw_engine_hard mgw_lane mgw_lane_hard mgw_dm_in \
               mgw_dm_out mgw_dm_out_hard mgw_dm_regs mgw_dm_slice4_hard
PNR_JOBS    ?= 2
PNR_CORES   ?= $(shell echo $$(( $$(nproc) / $(PNR_JOBS) )))
PNR_PERIOD  ?= 1876
PNR_COMMIT  ?= HEAD
# A laid-out block keeps its final database, netlist, layout, logs and reports; the stage
# databases before it are removed once the proof has run, unless PNR_KEEP_STAGES=1.
PNR_KEEP_STAGES ?= 0
PNR_CONFIG  := $(abspath syn/pnr/config.mk)
PNR_SDC     := $(abspath syn/pnr/constraints.sdc)
PNR_TARGETS := $(addprefix pnr-,$(PNR_BLOCKS))

PNR_PARAMS_mgw_regs      := HARD=0
PNR_PARAMS_mgw_mon       :=
PNR_PARAMS_mgw_sched     := HARD=0
PNR_PARAMS_mgw_sabm      := HARD=0
PNR_PARAMS_mgw_bdd       := HARD=0
PNR_PARAMS_mgw_ingress   := HARD=0
PNR_PARAMS_mgw_egress    := HARD=0
PNR_PARAMS_mgw_alloc     :=
PNR_PARAMS_mgw_enc       :=

# 4-lane engine and one lane
PNR_PARAMS_mgw_engine      := HARD=0 LANES=4
PNR_PARAMS_mgw_lane        := HARD=0
PNR_TOP_mgw_engine_hard    := mgw_engine
PNR_PARAMS_mgw_engine_hard := HARD=1 LANES=4
PNR_LIST_mgw_engine_hard   := hard.f
PNR_TOP_mgw_lane_hard      := mgw_lane
PNR_PARAMS_mgw_lane_hard   := HARD=1
PNR_LIST_mgw_lane_hard     := hard.f

# Channel and state banks of the frame store
PNR_TOP_mgw_ram_ch       := mgw_ram_sp
PNR_PARAMS_mgw_ram_ch    := DEPTH=16 WIDTH=1024
PNR_MACROS_mgw_ram_ch    := $(SYNTH_MACROS)
PNR_TOP_mgw_ram_st       := mgw_ram_sp
PNR_PARAMS_mgw_ram_st    := DEPTH=16 WIDTH=512
PNR_MACROS_mgw_ram_st    := $(SYNTH_MACROS)

$(foreach unit,mgw_ingress mgw_sabm mgw_bdd,$(eval PNR_TOP_$(unit)_hard := $(unit)))
$(foreach unit,mgw_ingress mgw_sabm mgw_bdd,$(eval PNR_LIST_$(unit)_hard := hard.f))
$(foreach unit,mgw_ingress mgw_sabm mgw_bdd,$(eval PNR_PARAMS_$(unit)_hard := HARD=1))

# Give the blocks with the most ports two more pin layers
# Repair the soft ingress hold to 10 ps as egress's, because its configuration inputs reach
# run_mode_reg through two cells and ended 0.05 ps short at the fast corner after routing.
PNR_FLOW_mgw_ingress      := IO_PLACER_H='M4 M6' IO_PLACER_V='M5 M7' HOLD_SLACK_MARGIN=10

# Place the bank macros back to back in the middle of the core, because the macro placer put
# them against the die edge with their pins facing it, and the data nets ran out of tracks there.
# Let hold repair buffer every macro input, because the macro's 50 ps hold time needs more
# buffers than the repair adds by default.
PNR_FLOW_mgw_ram          := IO_PLACER_H='M4 M6' IO_PLACER_V='M5 M7' \
                             MACRO_PLACEMENT_TCL=$(abspath syn/pnr/place_macros.tcl) \
                             POST_CTS_TCL=$(abspath syn/pnr/repair_hold.tcl)
PNR_FLOW_mgw_ram_ch       := $(PNR_FLOW_mgw_ram)
PNR_FLOW_mgw_ram_st       := $(PNR_FLOW_mgw_ram)

# Bank column and lane end of each build, and the hard-build frame store
# Bank 0 stands for every column, because BANK changes only the constant of its address skew.
PNR_TOP_mgw_fbuf_col          := mgw_fbuf_col
PNR_PARAMS_mgw_fbuf_col       := HARD=0 BANK=0
PNR_MACROS_mgw_fbuf_col       := $(SYNTH_MACROS)
PNR_TOP_mgw_fbuf_col_hard     := mgw_fbuf_col
PNR_PARAMS_mgw_fbuf_col_hard  := HARD=1 BANK=0
PNR_LIST_mgw_fbuf_col_hard    := hard.f
PNR_MACROS_mgw_fbuf_col_hard  := $(SYNTH_MACROS)
PNR_TOP_mgw_fbuf_lane         := mgw_fbuf_lane
PNR_PARAMS_mgw_fbuf_lane      := HARD=0
PNR_TOP_mgw_fbuf_lane_hard    := mgw_fbuf_lane
PNR_PARAMS_mgw_fbuf_lane_hard := HARD=1
PNR_LIST_mgw_fbuf_lane_hard   := hard.f
PNR_TOP_mgw_fbuf_hard         := mgw_fbuf
PNR_PARAMS_mgw_fbuf_hard      := HARD=1
PNR_LIST_mgw_fbuf_hard        := hard.f
PNR_MACROS_mgw_fbuf_hard      := $(SYNTH_MACROS)

# Place a bank column's macros in a grid of one column a slice and one row a set, because the
# sets of a slice share its write data, with channels between pairs of columns as in the whole
# store. Size the hard column's core for 20%, because at 40% its four rows of macros and their
# channels are taller than the core.
# Give a lane end two more pin layers, because it has over 4,000 ports in the soft build.
# Repair the column's hold to 10 ps as egress's, because a write-stripe input ended 3.8 ps short
# at the slow corner after routing, behind 17 ps of clock skew from the reference register.
PNR_FLOW_mgw_fbuf_col         := IO_PLACER_H='M4 M6' IO_PLACER_V='M5 M7' \
                                 MACRO_PLACEMENT_TCL=$(abspath syn/pnr/place_fbuf_col_macros.tcl) \
                                 POST_CTS_TCL=$(abspath syn/pnr/repair_hold.tcl) HOLD_SLACK_MARGIN=10
# The hard column takes a hold margin of 20 ps, because with 10 ps one write-data input still
# ended 0.02 ps short at the fast corner after routing.
PNR_FLOW_mgw_fbuf_col_hard    := $(PNR_FLOW_mgw_fbuf_col) CORE_UTILIZATION=20 HOLD_SLACK_MARGIN=20
PNR_FLOW_mgw_fbuf_lane        := IO_PLACER_H='M4 M6' IO_PLACER_V='M5 M7'
PNR_FLOW_mgw_fbuf_lane_hard   := IO_PLACER_H='M4 M6' IO_PLACER_V='M5 M7'

# Place the 128 macros of the hard frame store in bank columns with channels between them,
# because the networks need room beside every macro edge with pins. Size the core for 20%,
# because at 40% global routing ran short of tracks between the die edge and the macros.
# Give each bank column its ingress and egress bits on the bottom edge below it, each lane end a
# sixteenth of the top edge, and the requests the middle of the top edge, because pins left to
# the pin placer pulled the registers of a lane end or column across the die.
# Repair hold to 10 ps, because without the margin the routed store missed hold at the fast corner.
PNR_FLOW_mgw_fbuf_hard    := IO_PLACER_H='M4 M6' IO_PLACER_V='M5 M7' \
                             MACRO_PLACEMENT_TCL=$(abspath syn/pnr/place_fbuf_macros.tcl) \
                             PRE_IO_PLACEMENT_TCL=$(abspath syn/pnr/place_fbuf_pins.tcl) \
                             POST_CTS_TCL=$(abspath syn/pnr/repair_hold.tcl) \
                             CORE_UTILIZATION=20 HOLD_SLACK_MARGIN=10

# Repair egress hold to 10 ps, because its 4,096 read-data inputs ended up to 2 ps short at the
# fast corner once the routed wires were extracted.
# The egress block store and the encoder's tile store are 8 macros each. Place them back to back
# in the middle of the core and let hold repair buffer every macro input, as for the RAM banks.
PNR_MACROS_mgw_egress     := $(SYNTH_MACROS)
PNR_FLOW_mgw_egress       := HOLD_SLACK_MARGIN=10 \
                             MACRO_PLACEMENT_TCL=$(abspath syn/pnr/place_macros.tcl) \
                             POST_CTS_TCL=$(abspath syn/pnr/repair_hold.tcl)
PNR_MACROS_mgw_enc        := $(SYNTH_MACROS)
PNR_FLOW_mgw_enc          := MACRO_PLACEMENT_TCL=$(abspath syn/pnr/place_macros.tcl) \
                             POST_CTS_TCL=$(abspath syn/pnr/repair_hold.tcl)

# Demapper blocks
PNR_PARAMS_mgw_dm_in      :=
PNR_PARAMS_mgw_dm_out     := HARD=0
PNR_TOP_mgw_dm_out_hard   := mgw_dm_out
PNR_PARAMS_mgw_dm_out_hard := HARD=1
PNR_LIST_mgw_dm_out_hard  := hard.f
PNR_PARAMS_mgw_dm_regs    := HARD=0
PNR_TOP_mgw_dm_slice4     := mgw_dm_slice
PNR_PARAMS_mgw_dm_slice4  := HARD=0 UNITS=4
PNR_TOP_mgw_dm_slice4_hard    := mgw_dm_slice
PNR_PARAMS_mgw_dm_slice4_hard := HARD=1 UNITS=4
PNR_LIST_mgw_dm_slice4_hard   := hard.f

# Give the demapper's input and output stages two more pin layers, because each has over 6,500
# ports (4,096 symbol bits in and 3,072 word bits out, or 3,456 result bits in and 3,072 LLR
# bits out).
# Repair the input stage's hold to 10 ps as egress's, because its symbol inputs reach the input
# register through two cells and ended 0.6 ps short at the fast corner after routing.
PNR_FLOW_mgw_dm_in        := IO_PLACER_H='M4 M6' IO_PLACER_V='M5 M7' HOLD_SLACK_MARGIN=10
PNR_FLOW_mgw_dm_out       := IO_PLACER_H='M4 M6' IO_PLACER_V='M5 M7'
PNR_FLOW_mgw_dm_out_hard  := $(PNR_FLOW_mgw_dm_out)

# Top and file list of a block, by default the block's own name and the soft build
pnr_top  = $(or $(PNR_TOP_$(1)),$(1))
pnr_list = $(or $(PNR_LIST_$(1)),soft.f)

.PHONY: pnr pnr-report $(PNR_TARGETS)

# Report every block of the list from the build folder, failing on any block without its reports
pnr-report:
	@python3 scripts/pnr_report.py $(addprefix $(BUILD_DIR)/,$(PNR_BLOCKS))

pnr:
	@status=0; $(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(PNR_TARGETS) || status=1; \
	  python3 scripts/pnr_report.py $(addprefix $(BUILD_DIR)/,$(PNR_BLOCKS)) || status=1; \
	  exit $$status

$(PNR_TARGETS): SYNTH_SDC := $(PNR_SDC)
$(PNR_TARGETS): SYNTH_THREADS := $(PNR_CORES)
$(PNR_TARGETS): export CLOCK_PERIOD := $(PNR_PERIOD)
$(PNR_TARGETS): pnr-%:
	@test -d "$(PLATFORM_DIR)" || { echo "FAIL pnr-$* (no platform at PLATFORM_DIR)"; exit 1; }
	@rm -rf $(BUILD_DIR)/$*
	@mkdir -p $(BUILD_DIR)/$*/synth $(BUILD_DIR)/$*/src
	@echo "pnr $*: RTL of $$(git rev-parse --short $(PNR_COMMIT)), top $(call pnr_top,$*), parameters '$(PNR_PARAMS_$*)'"
	@git archive $(PNR_COMMIT) rtl | tar -x -C $(BUILD_DIR)/$*/src
	@cd $(BUILD_DIR)/$*/src && while read -r line; do \
	  case "$$line" in +incdir+*) echo "+incdir+$$PWD/$${line#+incdir+}" ;; \
	  *) if [ -f "$$line" ]; then echo "$$PWD/$$line"; fi ;; esac; \
	  done < rtl/$(call pnr_list,$*) > ../rtl.f
	@printf 'block %s\ntop %s\nparameters %s\nrtl_commit %s\nfile_list %s\nnetlist %s\nperiod %s\n' \
	  $* $(call pnr_top,$*) '$(PNR_PARAMS_$*)' $$(git rev-parse $(PNR_COMMIT)) $(BUILD_DIR)/$*/rtl.f \
	  $(BUILD_DIR)/$*/results/asap7/$*/base/6_final.v $(PNR_PERIOD) > $(BUILD_DIR)/$*/block.txt
	@echo "pnr $*: synthesis"
	@$(call synth_cmd,$(BUILD_DIR)/$*/rtl.f,$(call pnr_top,$*),$(PNR_PARAMS_$*),MGW_SYNTH_MACROS,$(BUILD_DIR)/$*/synth)
	@echo "pnr $*: layout (log in $(BUILD_DIR)/$*/flow.log)"
	@$(call pnr_cmd,$(PNR_CONFIG),$(BUILD_DIR)/$*,$*,$(BUILD_DIR)/$*/synth/$(call pnr_top,$*).v,$(PNR_SDC),$(PNR_CORES),\
	  PNR_BLOCK=$* PNR_TOP=$(call pnr_top,$*) PNR_NETLIST=$(BUILD_DIR)/$*/synth/$(call pnr_top,$*).v \
	  PNR_CLOCK_PERIOD=$(PNR_PERIOD) PNR_MACROS='$(PNR_MACROS_$*)' $(PNR_FLOW_$*)) \
	  || { echo "FAIL pnr-$* (log in $(BUILD_DIR)/$*/flow.log)"; exit 1; }
	@echo "pnr $*: proof of the routed netlist against the RTL"
	-@$(call equiv_cmd,$(BUILD_DIR)/$*/equiv-routed-$*,$(BUILD_DIR)/$*/rtl.f,$(call pnr_top,$*),\
	  $(PNR_PARAMS_$*),MGW_SYNTH_MACROS,$(BUILD_DIR)/$*/results/asap7/$*/base/6_final.v,routed,\
	  $(EQUIV_PHYSICAL_CELLS),$(shell git rev-parse --short $(PNR_COMMIT)))
	@if [ "$(PNR_KEEP_STAGES)" != 1 ]; then cd $(BUILD_DIR)/$*/results/asap7/$*/base && \
	  rm -f [1-5]_*.odb 6_1_fill.odb 6_1_merged.gds *.guide; fi
	@python3 scripts/pnr_report.py $(BUILD_DIR)/$*

# Proofs of the bank skew, allocator order, egress queue and launch, scheduler starts,
# encoder column state, framing and staircase store, and the demapper's gearboxes
# The longest proofs come first, so that they start first under make -j.
FORMAL_JOBS := sched eg_queue fbuf_skew alloc_order enc_col enc_frame enc_stair dm_gearbox

.PHONY: $(addprefix formal-,$(FORMAL_JOBS))

formal: $(addprefix formal-,$(FORMAL_JOBS))

# One proof; make -j runs them side by side
$(addprefix formal-,$(FORMAL_JOBS)): formal-%:
	@mkdir -p $(BUILD_DIR)/formal
	@echo "formal $*"
	@( cd dv/formal && $(CURDIR)/scripts/slot.sh sby -f -d $(BUILD_DIR)/formal/$* $*.sby \
	  > $(BUILD_DIR)/formal-$*.log 2>&1 ) \
	  && grep -q "DONE (PASS" $(BUILD_DIR)/formal-$*.log \
	  || { echo "FAIL formal-$* (log in $(BUILD_DIR)/formal-$*.log)"; exit 1; }
	@echo "PASS formal-$*"

# Every unit test and every listed top-level test
test:
	@TEST_RESULTS=$(BUILD_DIR)/test-results scripts/run_tests.sh "$(MAKE)"

# The decoder model against galois and the demapper model against NumPy
model-check:
	@mkdir -p $(BUILD_DIR)/model-check
	@$(CURDIR)/scripts/sim_check.sh model-check $(BUILD_DIR)/model-check/check.log \
	  $(TEST_TIMEOUT) python3 dv/scripts/check_model.py
	@$(CURDIR)/scripts/sim_check.sh model-check-dm $(BUILD_DIR)/model-check/check_dm.log \
	  $(TEST_TIMEOUT) python3 dv/scripts/check_dm_model.py --build $(BUILD_DIR)/model
	@$(CURDIR)/scripts/sim_check.sh model-check-sc $(BUILD_DIR)/model-check/check_sc.log $(TEST_TIMEOUT) env BUILD_DIR=$(BUILD_DIR) python3 dv/scripts/check_sc_model.py
	@$(CURDIR)/scripts/sim_check.sh model-check-enc-sc $(BUILD_DIR)/model-check/check_enc_sc.log \
	  $(TEST_TIMEOUT) python3 dv/scripts/check_enc_sc.py --build $(BUILD_DIR)/model

# One unit test
unit-%:
	@cd $(ROOT) && $(CURDIR)/scripts/sim_check.sh unit-$* $(BUILD_DIR)/unit-$*/sim.log \
	  $(TEST_TIMEOUT) $(call sim_cmd,dv/unit/$*/tb.f,tb_$*,$(SEED),$(MODEL_C) +SEED=$(SEED))

# Compile one unit test without running it
unit-build-%:
	@cd $(ROOT) && $(call sim_build_cmd,dv/unit/$*/tb.f,tb_$*)

# One top-level test: make top TEST=name SEED=n [VARIANT=hard]
# Tests named dm_* run on the demapper's bench with mgw_demap alone, rx_* with mgw_rx.
top_dm    = $(filter dm_% rx_%,$(TEST))
TOP_BENCH = $(if $(top_dm),dv/tb_dm/tb.f,dv/tb/tb.f)
TOP_TB    = $(if $(top_dm),tb_dm,tb)
TOP_RX    = $(if $(top_dm),$(call sim_param,RX=$(if $(filter rx_%,$(TEST)),1,0)))
TOP_ARGS  = $(MODEL_C) +TEST=$(TEST) +SEED=$(SEED) $(call sim_param,$(PARAMS_$(VARIANT))) $(TOP_RX)

top:
	@test -n "$(TEST)" || { echo "FAIL top (set TEST=name)"; exit 1; }
	@cd $(ROOT) && $(CURDIR)/scripts/sim_check.sh top-$(TEST)-$(SEED)-$(VARIANT) \
	  $(BUILD_DIR)/top-$(TEST)-$(SEED)-$(VARIANT)/sim.log $(TEST_TIMEOUT) \
	  $(call sim_cmd,$(TOP_BENCH),$(TOP_TB),$(SEED),$(TOP_ARGS))

# Compile a top-level testbench without running it (TEST picks the bench)
top-build:
	@cd $(ROOT) && $(call sim_build_cmd,$(TOP_BENCH),$(TOP_TB),$(TOP_ARGS))

# Line, branch and cover-point coverage of rtl/ in Verilator, both builds merged
# Every listed test and unit test runs; COVERAGE_SELECT limits the runs to a pattern.
# A selected run judges only the cover points that match COVERAGE_POINTS.
COVERAGE_JOBS   ?= $(JOBS)
COVERAGE_SELECT ?=
COVERAGE_POINTS ?=

.PHONY: coverage

coverage:
	python3 scripts/coverage.py --build $(BUILD_DIR)/coverage --jobs $(COVERAGE_JOBS) \
	  $(if $(COVERAGE_SELECT),--select '$(COVERAGE_SELECT)') \
	  $(if $(COVERAGE_POINTS),--points '$(COVERAGE_POINTS)')

# Planted faults that the tests must catch; MUTANTS_ARGS="--ids m40,m41" runs a few
mutants:
	python3 scripts/mutants.py --work $(BUILD_DIR)/mutants run --jobs $(JOBS) $(MUTANTS_ARGS)

# Add one row at a chosen line, for example
# AIM_ARGS="--at rtl/mgw_bdd.v:40 --operator 'xor to xnor' --unit bdd --test unit-bdd"
mutants-aim:
	python3 scripts/mutants.py --work $(BUILD_DIR)/mutants aim $(AIM_ARGS)

# Add rows to the table, for example DRAW_ARGS="--unit enc --count 6"
mutants-draw:
	python3 scripts/mutants.py --work $(BUILD_DIR)/mutants draw $(DRAW_ARGS)

# Point rows at lines that moved, after an RTL edit
mutants-reline:
	python3 scripts/mutants.py reline

# Bit-error-rate curves from the reference model
ber:
	$(MAKE) -C dv/model ber BUILD=$(BUILD_DIR)/model
	$(BUILD_DIR)/model/ber --defs rtl/mgw_defs.vh --jobs $(JOBS) $(BER_ARGS)

# Loss of the demapper's bit-exact path against floating point on 4D AWGN
.PHONY: ber-dm

ber-dm:
	$(MAKE) -C dv/model ber-dm BUILD=$(BUILD_DIR)/model
	$(BUILD_DIR)/model/ber_dm --defs rtl/mgw_defs.vh --jobs $(JOBS) $(BER_DM_ARGS)

clean:
	rm -rf $(BUILD)
