# Mangawhai-FEC build and test

include tools/tools.mk

ROOT         ?= .
BUILD        ?= build
SEED         ?= 1
VARIANT      ?= soft
TEST_TIMEOUT ?= 900
JOBS         ?= 2

TOP       := mgw_top
VARIANTS  := soft hard
PARAMS_soft := HARD=0
PARAMS_hard := HARD=1
MODEL_C   := $(filter-out %/ber.c,$(wildcard dv/model/*.c))
LINT_VLT  := lint/verilator.vlt
BUILD_DIR := $(abspath $(BUILD))

.PHONY: all lint test elab mutants mutants-draw ber clean top model-check
.PHONY: $(addprefix lint-,$(VARIANTS)) $(addprefix elab-,$(VARIANTS))

all: lint test elab

# Lint each shipped build with both readers
lint: $(addprefix lint-,$(VARIANTS))

$(addprefix lint-,$(VARIANTS)): lint-%:
	@mkdir -p $(BUILD_DIR)/lint-$*
	@echo "lint $* build"
	verilator --lint-only -Wall --top-module $(TOP) -G$(PARAMS_$*) \
	  --Mdir $(BUILD_DIR)/lint-$* $(LINT_VLT) -f rtl/$*.f
	slang --quiet --std 1364-2005 -Werror --top $(TOP) -G $(PARAMS_$*) -f rtl/$*.f
	@echo "PASS lint-$*"

# Read each build as synthesis does
elab: $(addprefix elab-,$(VARIANTS))

$(addprefix elab-,$(VARIANTS)): elab-%:
	@echo "elab $* build"
	$(call elab_cmd,rtl/$*.f,$(TOP),$(PARAMS_$*))
	@echo "PASS elab-$*"

# Every unit test and every listed top-level test
test:
	@scripts/run_tests.sh "$(MAKE)"

# The model against galois
model-check:
	@mkdir -p $(BUILD_DIR)/model-check
	@$(CURDIR)/scripts/sim_check.sh model-check $(BUILD_DIR)/model-check/check.log \
	  $(TEST_TIMEOUT) python3 dv/scripts/check_model.py

# One unit test
unit-%:
	@cd $(ROOT) && $(CURDIR)/scripts/sim_check.sh unit-$* $(BUILD_DIR)/unit-$*/sim.log \
	  $(TEST_TIMEOUT) $(call sim_cmd,dv/unit/$*/tb.f,tb_$*,$(SEED),$(MODEL_C) +SEED=$(SEED))

# Compile one unit test without running it
unit-build-%:
	@cd $(ROOT) && $(call sim_build_cmd,dv/unit/$*/tb.f,tb_$*)

# One top-level test: make top TEST=name SEED=n [VARIANT=hard]
TOP_ARGS = $(MODEL_C) +TEST=$(TEST) +SEED=$(SEED) $(call sim_param,$(PARAMS_$(VARIANT)))

top:
	@test -n "$(TEST)" || { echo "FAIL top (set TEST=name)"; exit 1; }
	@cd $(ROOT) && $(CURDIR)/scripts/sim_check.sh top-$(TEST)-$(SEED)-$(VARIANT) \
	  $(BUILD_DIR)/top-$(TEST)-$(SEED)-$(VARIANT)/sim.log $(TEST_TIMEOUT) \
	  $(call sim_cmd,dv/tb/tb.f,tb,$(SEED),$(TOP_ARGS))

# Compile the top-level testbench without running it
top-build:
	@cd $(ROOT) && $(call sim_build_cmd,dv/tb/tb.f,tb,$(TOP_ARGS))

# Planted faults that the unit tests must catch
mutants:
	python3 scripts/mutants.py run --jobs $(JOBS)

mutants-draw:
	python3 scripts/mutants.py draw

# Bit-error-rate curves from the reference model
ber:
	$(MAKE) -C dv/model ber BUILD=$(BUILD_DIR)/model
	$(BUILD_DIR)/model/ber --defs rtl/mgw_defs.vh --jobs $(JOBS) $(BER_ARGS)

clean:
	rm -rf $(BUILD)
