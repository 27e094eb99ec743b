# Karakul-QRS build and test

SHELL := bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := all

BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
PYTHON ?= python3

# Builds and their top modules
BUILDS := full drive
top_full := krk_qrs_top
top_drive := krk_qrs_drive_top

VLT := scripts/verilator.vlt
LINT_FLAGS := --lint-only --quiet -Wall --assert $(VLT)
SLANG_FLAGS := -q --error-limit 50 -Werror -Winferred-latch -Wunassigned-variable -Wundriven-port

RTL_FILES := $(sort $(shell find rtl -name '*.sv' -o -name '*.svh'))
KRK_SOURCES := $(sort $(shell find rtl dv/models -type f))

# Package and common blocks, for unit tests that need no other unit
KRK_COMMON_FILES := +incdir+rtl/include rtl/pkg/krk_pkg.sv \
  $(addprefix rtl/common/,krk_sync_cell.sv krk_reset_sync.sv krk_fifo.sv krk_rr_pick.sv \
  krk_ram_sp.sv krk_ram_1r1w.sv)
KRK_MACRO_MODELS := $(sort $(wildcard dv/models/*.sv))
COMMON_MODULES := krk_sync_cell krk_reset_sync krk_fifo krk_rr_pick krk_ram_sp krk_ram_1r1w

# Macro tilings linted with the models
MACRO_TILINGS := krk_ram_sp:4096:72 krk_ram_sp:256:128 krk_ram_sp:2048:78 \
  krk_ram_1r1w:128:128

.PHONY: all ci lint lint-common lint-format format elab elab-common test \
  test-results list-tests formal mutants mutants-ci mutants-draw clean FORCE

all: lint test elab

# Run every CI target, continue past a failure and count the targets
ci:
	@passed=0; failed=0; \
	for target in lint test elab mutants-ci; do \
	  echo "== make $$target"; \
	  if $(MAKE) --no-print-directory -k $$target; then \
	    passed=$$((passed + 1)); echo "== $$target passed"; \
	  else \
	    failed=$$((failed + 1)); echo "== $$target FAILED"; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[[ $$failed -eq 0 ]]

# Lint

lint: $(addprefix lint-,$(BUILDS)) lint-format

# Run slang even when Verilator fails, to see both reports
$(addprefix lint-,$(BUILDS)): lint-%:
	@echo "lint $(top_$*) (rtl/krk_$*.f)"
	@$(VERILATOR) $(LINT_FLAGS) --top-module $(top_$*) -f rtl/krk_$*.f; verilator_status=$$?; \
	  $(SLANG) $(SLANG_FLAGS) --top $(top_$*) -f rtl/krk_$*.f && [[ $$verilator_status -eq 0 ]]

lint-common:
	@set -e; for module in $(COMMON_MODULES); do \
	  echo "lint $$module"; \
	  $(VERILATOR) $(LINT_FLAGS) --top-module $$module $(KRK_COMMON_FILES); \
	  $(SLANG) $(SLANG_FLAGS) --top $$module $(KRK_COMMON_FILES); \
	done
	@set -e; for tiling in $(MACRO_TILINGS); do \
	  IFS=: read -r module depth width <<< "$$tiling"; \
	  echo "lint $$module $${depth}x$$width on macros"; \
	  $(VERILATOR) $(LINT_FLAGS) -DKRK_ASAP7_MACROS --top-module $$module \
	    -GDEPTH=$$depth -GWIDTH=$$width $(KRK_COMMON_FILES) $(KRK_MACRO_MODELS); \
	  $(SLANG) $(SLANG_FLAGS) -DKRK_ASAP7_MACROS --top $$module \
	    -GDEPTH=$$depth -GWIDTH=$$width $(KRK_COMMON_FILES) $(KRK_MACRO_MODELS); \
	done
	@echo "lint-common passed"

lint-format:
	@echo "format check of $(words $(RTL_FILES)) RTL files"
	@$(VERIBLE_FORMAT) --verify --inplace $(RTL_FILES)

format:
	$(VERIBLE_FORMAT) --inplace $(RTL_FILES)

# Elaboration checks

elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@scripts/elab.sh $(top_$*) rtl/krk_$*.f $(BUILD)/elab/$*

elab-common:
	@mkdir -p $(BUILD)/elab
	@printf '%s\n' $(KRK_COMMON_FILES) > $(BUILD)/elab/common.f
	@set -e; for module in $(COMMON_MODULES); do \
	  scripts/elab.sh $$module $(BUILD)/elab/common.f $(BUILD)/elab/$$module; \
	done

# Tests
#
# A test is a name in KRK_TESTS with a rule that writes
# $(BUILD)/tests/NAME/result. The result holds PASS, or FAIL and a reason.
# A simulation passes when it exits with status 0, prints a line that begins
# with PASS and prints no line that begins with FAIL or %Error, after an
# optional simulation time in brackets. Each unit adds
# dv/unit/UNIT/unit.mk and the top-level harness adds dv/top/top.mk.
#
# A SystemVerilog testbench is one call of krk_sv_test:
#   $(eval $(call krk_sv_test,NAME,TESTBENCH_TOP,FILES,SEED[,FLAGS[,PLUSARGS]]))
# FILES are sources, +incdir+ options and -f file lists from the repository
# root. The simulation starts from random state with the given fixed seed,
# which SEED=N on the command line replaces for every test.
# Any other program is one call of krk_cmd_test:
#   $(eval $(call krk_cmd_test,NAME,PREREQUISITES,COMMAND))

TEST_TIMEOUT ?= 600
KRK_TESTS :=
KRK_SIM_FLAGS := --binary --timing --assert -Wall $(VLT) \
  --x-assign unique --x-initial unique

define krk_sv_test
KRK_TESTS += $(1)

$(BUILD)/tests/$(1)/obj/V$(2): $(KRK_SOURCES) $(VLT) Makefile $(lastword $(MAKEFILE_LIST)) \
    $(wildcard $(filter-out -% +%,$(3)))
	@mkdir -p $(BUILD)/tests/$(1)
	@echo "build $(1)"
	+@$(VERILATOR) $(KRK_SIM_FLAGS) $(5) --top-module $(2) \
	  -Mdir $(BUILD)/tests/$(1)/obj $(3) > $(BUILD)/tests/$(1)/build.log 2>&1 || \
	  { grep -E '^%(Error|Warning)' $(BUILD)/tests/$(1)/build.log | head -n 10; \
	    echo "FAIL $(1): build failed (log in $(BUILD)/tests/$(1)/build.log)"; exit 1; }

$(BUILD)/tests/$(1)/result: $(BUILD)/tests/$(1)/obj/V$(2) FORCE
	@scripts/run-test.sh $(1) $(BUILD)/tests/$(1) $(or $(TIMEOUT_$(1)),$(TEST_TIMEOUT)) \
	  $$< +verilator+seed+$(or $(SEED),$(4)) +verilator+rand+reset+2 $(6)
endef

define krk_cmd_test
KRK_TESTS += $(1)

$(BUILD)/tests/$(1)/result: $(2) FORCE
	@scripts/run-test.sh $(1) $(BUILD)/tests/$(1) $(or $(TIMEOUT_$(1)),$(TEST_TIMEOUT)) $(3)
endef

-include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/top/top.mk
-include syn/synth.mk
-include dv/eqy/eqy.mk

# Run every test, even after a failure, then summarize
test:
	@rm -f $(KRK_TESTS:%=$(BUILD)/tests/%/result)
	@$(MAKE) --no-print-directory -k test-results || true
	@scripts/test-summary.sh $(BUILD)/tests dv/known_issues.txt $(KRK_TESTS)

test-results: $(KRK_TESTS:%=$(BUILD)/tests/%/result)

# Run one test by name, as in make test-fifo_random
$(KRK_TESTS:%=test-%): test-%:
	@rm -f $(BUILD)/tests/$*/result
	@$(MAKE) --no-print-directory $(BUILD)/tests/$*/result || true
	@scripts/test-summary.sh $(BUILD)/tests dv/known_issues.txt $*

list-tests:
	@printf '%s\n' $(KRK_TESTS)

# Formal proofs, which each fragment adds to FORMAL_TARGETS
formal:
	@[[ -n "$(strip $(FORMAL_TARGETS))" ]] || { echo "FAIL formal: no proofs registered"; exit 1; }
	@$(MAKE) --no-print-directory -k $(FORMAL_TARGETS)

# Mutants

MUTANT_TIMEOUT ?= 300
MUTANT_JOBS ?= 4
MUTANT_FLAGS := --timeout $(MUTANT_TIMEOUT) --jobs $(MUTANT_JOBS)

mutants-draw:
	$(PYTHON) scripts/mutants.py draw

mutants:
	$(PYTHON) scripts/mutants.py run $(MUTANT_FLAGS)

mutants-ci:
	$(PYTHON) scripts/mutants.py run --ci $(MUTANT_FLAGS)

clean:
	rm -rf $(BUILD)

FORCE:
