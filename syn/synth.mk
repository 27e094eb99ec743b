# Synthesis and timing targets

SYNTH_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SYNTH_BUILD ?= $(abspath $(or $(BUILD),build)/synth)
include $(SYNTH_DIR)/file_list.mk

# The chips of the reduced size have tops of the same names, so they are
# synthesized in a work area of their own
SYNTH_BUILD_Q4 ?= $(SYNTH_BUILD)-q4
SYNTH_BUILD_Q24 ?= $(SYNTH_BUILD)-q24
SYNTH_CORES ?= 2
SYNTH_MEMORY_KB ?= 12000000

# Run the stock flow from its own folder with the work area in the build folder:
# module, flow settings, and the work area if not SYNTH_BUILD. TMPDIR is kept
# short because abc hangs on a long one. The virtual memory cap stops a
# runaway run before it takes the machine.
krk_work = $(or $(2),$(SYNTH_BUILD))/$(1)
krk_flow = ulimit -v $(SYNTH_MEMORY_KB) && TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(SYNTH_DIR)/config.mk WORK_HOME=$(call krk_work,$(1),$(3)) \
  DESIGN_NAME=$(1) DESIGN_NICKNAME=$(1) NUM_CORES=$(SYNTH_CORES) $(2)

krk_netlist = $(call krk_work,$(1),$(2))/results/asap7/$(1)/base/1_2_yosys.v

# Time a synthesized netlist at the slow corner, bottom-up. A module used more
# than once that holds at least SYNTH_MODEL_CELLS cells, counted with the
# modules below it that have no model, is timed alone and replaced by its
# timing model in its parent. A module used once gets a model from
# SYNTH_MODEL_CELLS_ONCE cells.
SYNTH_MODEL_CELLS ?= 4000
SYNTH_MODEL_CELLS_ONCE ?= 200000

define krk_timing_recipe
	@[ -f $(call krk_netlist,$(1),$(3)) ] || { echo "FAIL $(1): no netlist in $(call krk_work,$(1),$(3))"; exit 1; }
	@echo "time $(1) at the slow corner (report in $(call krk_work,$(1),$(3))/timing.rpt)"
	@start=$$(date +%s); \
	  libs=$$($(call krk_flow,$(1),$(2),$(3)) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p'); \
	  python3 $(SYNTH_DIR)/hier_timing.py --top $(1) --netlist $(call krk_netlist,$(1),$(3)) \
	    --stat $(call krk_work,$(1),$(3))/reports/asap7/$(1)/base/synth_stat.txt \
	    --sdc $(SYNTH_DIR)/constraint.sdc --libs "$$libs" --threshold $(SYNTH_MODEL_CELLS) \
	    --threshold-once $(SYNTH_MODEL_CELLS_ONCE) \
	    --memory-kb $(SYNTH_MEMORY_KB) --jobs $(SYNTH_CORES) --work $(call krk_work,$(1),$(3))/timing \
	    --report $(call krk_work,$(1),$(3))/timing.rpt || { echo "FAIL $(1): timing failed"; exit 1; }; \
	  echo "timing of $(1) took $$(( $$(date +%s) - start )) s"
	@sed -n '/^== summary/,$$p' $(call krk_work,$(1),$(3))/timing.rpt
	@if grep -q '^worst slack *-' $(call krk_work,$(1),$(3))/timing.rpt; then \
	  echo "FAIL $(1): negative setup slack"; exit 1; fi
endef

# Synthesize one module, then time its netlist: module, flow settings and
# work area, as for krk_flow
define krk_synth_recipe
	@[ -n "$(FLOW_HOME)" ] || { echo "FAIL synth: FLOW_HOME is not set"; exit 1; }
	@[ -n "$(1)" ] || { echo "FAIL synth-unit: name a module, as in UNIT=krk_event_queue"; exit 1; }
	@mkdir -p $(call krk_work,$(1),$(3))
	@echo "synthesize $(1) (log in $(call krk_work,$(1),$(3))/synth.log)"
	@start=$$(date +%s); $(call krk_flow,$(1),$(2),$(3)) $(call krk_netlist,$(1),$(3)) \
	  > $(call krk_work,$(1),$(3))/synth.log 2>&1 || \
	  { grep -E 'ERROR|Error|bad_alloc|Killed' $(call krk_work,$(1),$(3))/synth.log | head -n 20; \
	    echo "FAIL $(1): synthesis failed"; exit 1; }; \
	  echo "synthesis of $(1) took $$(( $$(date +%s) - start )) s"
	$(call krk_timing_recipe,$(1),$(2),$(3))
endef

.PHONY: synth synth-full synth-drive synth-full_q4 synth-drive_q4 synth-full_q24 synth-drive_q24 \
  synth-unit synth-timing

# A unit is read from the full chip's list of its size: SYNTH_QUBITS=24 takes
# rtl/krk_full_q24.f and works in SYNTH_BUILD_Q24
SYNTH_QUBITS ?= 16
synth_unit_size = $(if $(filter 24,$(SYNTH_QUBITS)),KRK_BUILD=full_q24,$(if $(filter 4,$(SYNTH_QUBITS)),KRK_BUILD=full_q4))
synth_unit_work = $(if $(filter 24,$(SYNTH_QUBITS)),$(SYNTH_BUILD_Q24),$(if $(filter 4,$(SYNTH_QUBITS)),$(SYNTH_BUILD_Q4)))

synth-unit:
	$(call krk_synth_recipe,$(UNIT),$(synth_unit_size),$(synth_unit_work))

# Time the netlist that is already in the work area of UNIT, a unit or a chip
synth-timing:
	@[ -n "$(FLOW_HOME)" ] || { echo "FAIL synth: FLOW_HOME is not set"; exit 1; }
	@[ -n "$(UNIT)" ] || { echo "FAIL synth-timing: name a module, as in UNIT=krk_qrs_top"; exit 1; }
	$(call krk_timing_recipe,$(UNIT),$(synth_unit_size),$(synth_unit_work))

# Keep every module of a chip apart, so that abc maps each distinct module once
# and alone. This bounds the run time and memory of a chip of millions of cells.
synth: synth-full

synth-full:
	$(call krk_synth_recipe,krk_qrs_top,KRK_BUILD=full SYNTH_HIERARCHICAL=1)

synth-drive:
	$(call krk_synth_recipe,krk_qrs_drive_top,KRK_BUILD=drive SYNTH_HIERARCHICAL=1)

synth-full_q4:
	$(call krk_synth_recipe,krk_qrs_top,KRK_BUILD=full_q4 SYNTH_HIERARCHICAL=1,$(SYNTH_BUILD_Q4))

synth-drive_q4:
	$(call krk_synth_recipe,krk_qrs_drive_top,KRK_BUILD=drive_q4 SYNTH_HIERARCHICAL=1,$(SYNTH_BUILD_Q4))

synth-full_q24:
	$(call krk_synth_recipe,krk_qrs_top,KRK_BUILD=full_q24 SYNTH_HIERARCHICAL=1,$(SYNTH_BUILD_Q24))

synth-drive_q24:
	$(call krk_synth_recipe,krk_qrs_drive_top,KRK_BUILD=drive_q24 SYNTH_HIERARCHICAL=1,$(SYNTH_BUILD_Q24))
