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

# Builds and their top modules. The _q4 and _q24 builds are the sizes of four
# and 24 qubits, whose file lists define KRK_QUBITS and include the default
# lists.
BUILDS := full drive full_q4 drive_q4 full_q24 drive_q24
top_full := krk_qrs_top
top_drive := krk_qrs_drive_top
top_full_q4 := krk_qrs_top
top_drive_q4 := krk_qrs_drive_top
top_full_q24 := krk_qrs_top
top_drive_q24 := krk_qrs_drive_top

VLT := scripts/verilator.vlt
LINT_FLAGS := --lint-only --quiet -Wall --assert $(VLT)
# Verilator keeps only the first synchronous use of each net, and a waived one
# in an assertion can hide a real one in the logic. A second pass with the
# assertions compiled out checks the resets of the logic alone.
RESET_LINT_FLAGS := --lint-only --quiet -Wno-lint -Wno-style -Wwarn-SYNCASYNCNET \
  -DSYNTHESIS $(VLT)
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
  krk_ram_1r1w:128:128 krk_ram_1r1w:128:64 krk_ram_sp:256:256 krk_ram_sp:256:64

.PHONY: all ci lint lint-common lint-format format elab elab-common test \
  test-prepare test-results test-named sim-runtime list-tests formal mutants mutants-draw clean FORCE

all: lint test elab

# Run every CI target, continue past a failure and count the targets
ci:
	@passed=0; failed=0; \
	for target in lint test coverage elab formal mutants; do \
	  echo "== make $$target"; start=$$(date +%s); \
	  if $(MAKE) --no-print-directory -k $$target; then \
	    passed=$$((passed + 1)); echo "== $$target passed in $$(( $$(date +%s) - start )) s"; \
	  else \
	    failed=$$((failed + 1)); echo "== $$target FAILED in $$(( $$(date +%s) - start )) s"; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[[ $$failed -eq 0 ]]

# Lint

lint: $(addprefix lint-,$(BUILDS)) lint-format

.PHONY: $(foreach tool,verilator slang,$(addprefix lint-$(tool)-,$(BUILDS)))

# Verilator and slang run as separate jobs, and make -k shows both reports
$(addprefix lint-,$(BUILDS)): lint-%: lint-verilator-% lint-slang-%

$(addprefix lint-verilator-,$(BUILDS)): lint-verilator-%:
	@echo "lint $(top_$*) (rtl/krk_$*.f) with Verilator"
	@$(VERILATOR) $(LINT_FLAGS) --top-module $(top_$*) -f rtl/krk_$*.f
	@$(VERILATOR) $(RESET_LINT_FLAGS) --top-module $(top_$*) -f rtl/krk_$*.f

$(addprefix lint-slang-,$(BUILDS)): lint-slang-%:
	@echo "lint $(top_$*) (rtl/krk_$*.f) with slang"
	@$(SLANG) $(SLANG_FLAGS) --top $(top_$*) -f rtl/krk_$*.f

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

include dv/coverage.mk

# A wall-clock guard only, because every testbench stops itself on a cycle
# watchdog. The longest 24-qubit link tests take about 300 CPU seconds and
# ran past 600 s of wall time on a loaded machine.
TEST_TIMEOUT ?= 1200
KRK_TESTS :=
KRK_SIM_FLAGS := --cc --exe --main --timing --assert -Wall $(VLT) \
  --x-assign unique --x-initial unique $(KRK_COVERAGE_FLAGS)
KRK_HARNESS_FLAGS := --cc --exe --assert -Wall $(VLT) --x-assign unique --x-initial unique \
  $(KRK_COVERAGE_FLAGS)
VERILATOR_ROOT_DIR := $(shell $(VERILATOR) --getenv VERILATOR_ROOT)
empty :=
space := $(empty) $(empty)

# Builds and test runs write their user, system and wall seconds to a
# build.time or run.time file beside their log
KRK_TIME_FORMAT := TIMEFORMAT='user %3U system %3S wall %3R'

# Compiler cache, kept in the build folder because CI starts from a fresh
# clone with an empty home. A cache command or folder already in the
# environment is kept, so that the mutant trees share the cache of the tree
# they were copied from.
OBJCACHE ?= $(if $(shell command -v ccache),ccache)
CCACHE_DIR ?= $(abspath $(BUILD))/ccache
CCACHE_BASEDIR ?= $(CURDIR)
export OBJCACHE CCACHE_DIR CCACHE_BASEDIR

# The Verilator runtime is compiled at -O2, not at the -Os of its makefile,
# because every assertion of a model calls its assertion control once a clock
# edge. At -Os that call took about a sixth of a top-level run.
KRK_RUNTIME_OPT ?= -O2

# Compile a verilated model with its own makefile: directory, prefix. The
# recursive make takes its jobs from ours.
krk_model_make = $(MAKE) --no-print-directory -C $(1) -f $(2).mk

# A unit bench is compiled as one file. Split into parts, each part would
# parse the Verilator headers again and the model would build two
# precompiled headers, which costs more than the code of a unit at -O0.
krk_unit_make = $(call krk_model_make,$(1),$(2)) VM_PARALLEL_BUILDS=0 OPT_GLOBAL=$(KRK_RUNTIME_OPT)

# Verilator runtimes, compiled once for the SystemVerilog benches and once for
# the C++ harnesses. A bench copies a runtime only when its own makefile would
# compile it with the same commands, optimization level and the bench's own
# C++ defines and the compiler cache aside.
KRK_RUNTIME ?= $(BUILD)/sim-runtime
KRK_HARNESS_RUNTIME ?= $(KRK_RUNTIME)/harness
KRK_HARNESS_RUNTIME_OBJECTS := verilated.o verilated_threads.o verilated_cov.o \
  $(if $(wildcard $(VERILATOR_ROOT_DIR)/include/verilated_covergroup.cpp),verilated_covergroup.o)
KRK_RUNTIME_OBJECTS := $(KRK_HARNESS_RUNTIME_OBJECTS) verilated_timing.o
krk_runtime_commands = $(MAKE) --no-print-directory -s -n -B -C $(1) -f $(2).mk OPT_GLOBAL= \
  VM_USER_CFLAGS= OBJCACHE= $(3)

# Copy a runtime into a model folder: folder, prefix, runtime, objects
krk_runtime_copy = { $(call krk_runtime_commands,$(1),$(2),$(4)) | cmp -s - $(3)/commands && \
  cp $(addprefix $(3)/,$(4)) $(1)/ || \
  echo "runtime commands differ, compiling the runtime here"; }

# The delay makes the first model a timed one
$(KRK_RUNTIME)/commands: runtime_flags = $(KRK_SIM_FLAGS)
$(KRK_RUNTIME)/commands: runtime_objects = $(KRK_RUNTIME_OBJECTS)
$(KRK_RUNTIME)/commands: runtime_delay = \#1
$(KRK_HARNESS_RUNTIME)/commands: runtime_flags = $(KRK_HARNESS_FLAGS)
$(KRK_HARNESS_RUNTIME)/commands: runtime_objects = $(KRK_HARNESS_RUNTIME_OBJECTS)
$(KRK_HARNESS_RUNTIME)/commands: runtime_delay =

$(KRK_RUNTIME)/commands $(KRK_HARNESS_RUNTIME)/commands: $(VLT) Makefile dv/coverage.mk \
    $(VERILATOR_ROOT_DIR)/include/verilated.mk
	@mkdir -p $(@D)
	@echo "build the Verilator runtime in $(@D)"
	@printf 'module krk_sim_runtime;\n  initial $(runtime_delay) $$finish;\nendmodule\n' \
	  > $(@D)/krk_sim_runtime.sv
	+@$(KRK_TIME_FORMAT); { time { $(VERILATOR) $(runtime_flags) --top-module krk_sim_runtime -Mdir $(@D) \
	  $(@D)/krk_sim_runtime.sv && \
	  $(call krk_model_make,$(@D),Vkrk_sim_runtime) OPT_GLOBAL=$(KRK_RUNTIME_OPT) $(runtime_objects) && \
	  $(call krk_runtime_commands,$(@D),Vkrk_sim_runtime,$(runtime_objects)) > $@.new; } \
	  > $(@D)/build.log 2>&1; } 2> $(@D)/build.time || \
	  { tail -n 10 $(@D)/build.log; echo "FAIL Verilator runtime (log in $(@D)/build.log)"; exit 1; }
	@mv $@.new $@

# Most unit tests run for well under a second, so their benches are
# compiled without optimization, which halves the build. The benches named
# here, after their first test, run long enough to pay for -Os.
KRK_SIM_OPT ?= -O0
KRK_SIM_OPT_LONG ?= -Os
KRK_LONG_BENCHES := event_queue_trigger event_queue_acquire integrator router_random

# Tests with the same top, sources and flags share the build of the first
# one, because their seeds and plusargs only matter at run time. A failed
# build writes a failing result for each of them.
define krk_sv_test
KRK_TESTS += $(1)
krk_bench_key := $(subst =,.eq.,$(subst $(space),.,$(strip $(2) $(3) $(5))))
ifeq ($$(krk_bench.$$(krk_bench_key)),)
krk_bench.$$(krk_bench_key) := $(1)

$(BUILD)/tests/$(1)/obj/V$(2): $(KRK_SOURCES) $(VLT) Makefile dv/coverage.mk dv/coverage.vlt $(lastword $(MAKEFILE_LIST)) \
    $(wildcard $(filter-out -% +%,$(3))) $(KRK_RUNTIME)/commands
	@mkdir -p $(BUILD)/tests/$(1)
	@echo "build $(1)$$(if $$(filter-out $(1),$$(krk_bench_tests.$(1))), (also for $$(filter-out $(1),$$(krk_bench_tests.$(1)))))"
	+@$(KRK_TIME_FORMAT); { time { $(VERILATOR) $(KRK_SIM_FLAGS) $(5) --top-module $(2) -Mdir $(BUILD)/tests/$(1)/obj $(3) && \
	    $(call krk_runtime_copy,$(BUILD)/tests/$(1)/obj,V$(2),$(KRK_RUNTIME),$(KRK_RUNTIME_OBJECTS)) && \
	    $(call krk_unit_make,$(BUILD)/tests/$(1)/obj,V$(2)) \
	      OPT_FAST=$(if $(filter $(1),$(KRK_LONG_BENCHES)),$(KRK_SIM_OPT_LONG),$(KRK_SIM_OPT)); } \
	  > $(BUILD)/tests/$(1)/build.log 2>&1; } 2> $(BUILD)/tests/$(1)/build.time || \
	  { grep -E '^%(Error|Warning)|error:' $(BUILD)/tests/$(1)/build.log | head -n 10; \
	    for test in $$(krk_bench_tests.$(1)); do mkdir -p $(BUILD)/tests/$$$$test; \
	      echo "FAIL build failed (log in $(BUILD)/tests/$(1)/build.log)" > $(BUILD)/tests/$$$$test/result; \
	    done; \
	    echo "FAIL $(1): build failed (log in $(BUILD)/tests/$(1)/build.log)"; exit 1; }
endif
krk_bench_tests.$$(krk_bench.$$(krk_bench_key)) += $(1)

$(BUILD)/tests/$(1)/result: $(BUILD)/tests/$$(krk_bench.$$(krk_bench_key))/obj/V$(2) FORCE
	@scripts/run-test.sh $(1) $(BUILD)/tests/$(1) $(or $(TIMEOUT_$(1)),$(TEST_TIMEOUT)) \
	  $$< +verilator+seed+$(or $(SEED),$(4)) +verilator+rand+reset+2 $(call krk_coverage_plusarg,$(1)) $(6)
endef

define krk_cmd_test
KRK_TESTS += $(1)

$(BUILD)/tests/$(1)/result: $(2) FORCE
	@scripts/run-test.sh $(1) $(BUILD)/tests/$(1) $(or $(TIMEOUT_$(1)),$(TEST_TIMEOUT)) $(3)
endef

-include $(sort $(wildcard dv/unit/*/unit.mk))
-include dv/formal/decoder/formal.mk
-include dv/formal/timebase/formal.mk
-include dv/top/top.mk
-include syn/synth.mk
-include syn/pnr.mk
-include dv/eqy/eqy.mk
-include dv/gls/gls.mk

# Run every test, even after a failure, then summarize. The first pass
# verilates the top-level models while the rest of its harness compiles, so
# that their long C++ compile is started ahead of the unit benches. Make
# starts ready targets in the order of their prerequisites, so the builds
# listed first and the longest runs lead.
test:
	@rm -f $(KRK_TESTS:%=$(BUILD)/tests/%/result)
	@$(MAKE) --no-print-directory -k test-prepare || true
	@$(MAKE) --no-print-directory -k test-results || true
	@scripts/test-summary.sh $(BUILD)/tests dv/known_issues.txt $(KRK_TESTS)

# The longest runs, longest first
KRK_LONG_TESTS := accuracy_full_scale accuracy_phase_grid accuracy_rotating accuracy_long top_capture_rules \
  top_soak_two accuracy accuracy_round_grid accuracy_loud top_capture_mixer top_link_resets top_link_latency \
  top_link_packet top_link_random router_random_q24 event_queue_acquire integrator_booking event_queue_trigger \
  top_soak top_capture_raw link
KRK_TEST_ORDER := $(foreach test,$(KRK_LONG_TESTS),$(filter $(test),$(KRK_TESTS))) $(filter-out $(KRK_LONG_TESTS),$(KRK_TESTS))

test-prepare: $(KRK_TEST_PREPARE) sim-runtime

sim-runtime: $(KRK_RUNTIME)/commands $(KRK_HARNESS_RUNTIME)/commands

test-results: $(KRK_TEST_FIRST) $(KRK_TEST_ORDER:%=$(BUILD)/tests/%/result)

# Run tests by name, as in make test-fifo_random. The named tests run in one
# make, so that tests which share a bench never build it twice at once.
KRK_NAMED_TESTS := $(patsubst test-%,%,$(filter $(KRK_TESTS:%=test-%),$(MAKECMDGOALS)))

ifneq ($(KRK_NAMED_TESTS),)
$(KRK_NAMED_TESTS:%=test-%): test-named
	@:

test-named:
	@rm -f $(KRK_NAMED_TESTS:%=$(BUILD)/tests/%/result)
	@$(MAKE) --no-print-directory -k $(KRK_NAMED_TESTS:%=$(BUILD)/tests/%/result) || true
	@scripts/test-summary.sh $(BUILD)/tests dv/known_issues.txt $(KRK_NAMED_TESTS)
endif

list-tests:
	@printf '%s\n' $(KRK_TESTS)

# Formal proofs, which each fragment adds to FORMAL_TARGETS. Make starts the
# longest proofs first.
FORMAL_FIRST := formal-dma-engine-drops formal-event-queue
FORMAL_ORDER := $(filter $(FORMAL_FIRST),$(FORMAL_TARGETS)) $(filter-out $(FORMAL_FIRST),$(FORMAL_TARGETS))

formal:
	@[[ -n "$(strip $(FORMAL_TARGETS))" ]] || { echo "FAIL formal: no proofs registered"; exit 1; }
	@$(MAKE) --no-print-directory -k $(FORMAL_ORDER)

# Mutants

# The mutants take as many jobs as make was given, or every core
MUTANT_TIMEOUT ?= 300
MUTANT_JOBS ?=
MUTANT_FLAGS := --timeout $(MUTANT_TIMEOUT) --jobs $(or $(MUTANT_JOBS),0)

# Draw two rows for each module named in MUTANT_MODULES, or 30 across every unit
MUTANT_MODULES ?=
MUTANT_CHANGED_SINCE ?=
MUTANT_COUNT ?= 30

mutants-draw:
	$(PYTHON) scripts/mutants.py draw --count $(MUTANT_COUNT) $(if $(strip $(MUTANT_MODULES)),--modules \
	  "$(MUTANT_MODULES)") $(if $(MUTANT_CHANGED_SINCE),--changed-since $(MUTANT_CHANGED_SINCE))

# Marked as recursive, so that --output-sync shows each verdict as it comes
mutants:
	+$(PYTHON) scripts/mutants.py run $(MUTANT_FLAGS)

clean:
	rm -rf $(BUILD)

FORCE:
