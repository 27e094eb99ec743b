# Synthesis and timing targets

SYNTH_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SYNTH_BUILD ?= $(abspath $(or $(BUILD),build)/synth)
SYNTH_CORES ?= 2
SYNTH_MEMORY_KB ?= 12000000

# Run the stock flow from its own folder with the work area in the build folder.
# TMPDIR is kept short because abc hangs on a long one. The virtual memory cap
# stops a runaway run before it takes the machine.
krk_flow = ulimit -v $(SYNTH_MEMORY_KB) && TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(SYNTH_DIR)/config.mk WORK_HOME=$(SYNTH_BUILD)/$(1) \
  DESIGN_NAME=$(1) DESIGN_NICKNAME=$(1) NUM_CORES=$(SYNTH_CORES) $(2)

krk_netlist = $(SYNTH_BUILD)/$(1)/results/asap7/$(1)/base/1_2_yosys.v

# Synthesize one module, then time its netlist at the slow corner. The timing
# step loads only the slow-corner libraries, to save memory.
define krk_synth_recipe
	@[ -n "$(FLOW_HOME)" ] || { echo "FAIL synth: FLOW_HOME is not set"; exit 1; }
	@[ -n "$(1)" ] || { echo "FAIL synth-unit: name a module, as in UNIT=krk_event_queue"; exit 1; }
	@mkdir -p $(SYNTH_BUILD)/$(1)
	@echo "synthesize $(1) (log in $(SYNTH_BUILD)/$(1)/synth.log)"
	@start=$$(date +%s); $(call krk_flow,$(1),$(2)) $(call krk_netlist,$(1)) \
	  > $(SYNTH_BUILD)/$(1)/synth.log 2>&1 || \
	  { grep -E 'ERROR|Error|bad_alloc|Killed' $(SYNTH_BUILD)/$(1)/synth.log | head -n 20; \
	    echo "FAIL $(1): synthesis failed"; exit 1; }; \
	  echo "synthesis of $(1) took $$(( $$(date +%s) - start )) s"
	@echo "time $(1) at the slow corner (report in $(SYNTH_BUILD)/$(1)/timing.rpt)"
	@start=$$(date +%s); $(call krk_flow,$(1),$(2)) CORNERS=WC run RUN_SCRIPT=$(SYNTH_DIR)/timing.tcl \
	  RUN_LOG_NAME_STEM=timing > $(SYNTH_BUILD)/$(1)/timing.log 2>&1 || \
	  { tail -n 20 $(SYNTH_BUILD)/$(1)/timing.log; echo "FAIL $(1): timing failed"; exit 1; }; \
	  echo "timing of $(1) took $$(( $$(date +%s) - start )) s"
	@sed -n '/^== summary/,$$p' $(SYNTH_BUILD)/$(1)/timing.rpt
endef

.PHONY: synth synth-full synth-drive synth-unit

synth-unit:
	$(call krk_synth_recipe,$(UNIT))

# Keep every module of a chip apart, so that abc maps each distinct module once
# and alone. This bounds the run time and memory of a chip of millions of cells.
synth: synth-full

synth-full:
	$(call krk_synth_recipe,krk_qrs_top,KRK_BUILD=full SYNTH_HIERARCHICAL=1)

synth-drive:
	$(call krk_synth_recipe,krk_qrs_drive_top,KRK_BUILD=drive SYNTH_HIERARCHICAL=1)
