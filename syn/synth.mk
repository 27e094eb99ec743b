# Synthesis and timing targets

SYNTH_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SYNTH_BUILD ?= $(abspath $(or $(BUILD),build)/synth)
SYNTH_CORES ?= 2
SYNTH_TOP ?= krk_qrs_top

# Run the stock flow from its own folder with the work area in the build folder.
# TMPDIR is kept short because abc hangs on a long one.
krk_flow = TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(SYNTH_DIR)/config.mk WORK_HOME=$(SYNTH_BUILD)/$(1) \
  DESIGN_NAME=$(1) DESIGN_NICKNAME=$(1) NUM_CORES=$(SYNTH_CORES) $(2)

# Synthesize one module, then time its netlist at the slow corner
define krk_synth_recipe
	@[ -n "$(FLOW_HOME)" ] || { echo "FAIL synth: FLOW_HOME is not set"; exit 1; }
	@[ -n "$(1)" ] || { echo "FAIL synth-unit: name a module, as in UNIT=krk_event_queue"; exit 1; }
	@mkdir -p $(SYNTH_BUILD)/$(1)
	@echo "synthesize $(1) (log in $(SYNTH_BUILD)/$(1)/synth.log)"
	@$(call krk_flow,$(1),$(2)) synth > $(SYNTH_BUILD)/$(1)/synth.log 2>&1 || \
	  { grep -E 'ERROR|Error' $(SYNTH_BUILD)/$(1)/synth.log | head -n 20; \
	    echo "FAIL $(1): synthesis failed"; exit 1; }
	@echo "time $(1) at the slow corner (report in $(SYNTH_BUILD)/$(1)/timing.rpt)"
	@$(call krk_flow,$(1),$(2)) run RUN_SCRIPT=$(SYNTH_DIR)/timing.tcl RUN_LOG_NAME_STEM=timing \
	  > $(SYNTH_BUILD)/$(1)/timing.log 2>&1 || \
	  { tail -n 20 $(SYNTH_BUILD)/$(1)/timing.log; echo "FAIL $(1): timing failed"; exit 1; }
	@sed -n '/^== summary/,$$p' $(SYNTH_BUILD)/$(1)/timing.rpt
endef

.PHONY: synth synth-unit

synth-unit:
	$(call krk_synth_recipe,$(UNIT))

# Keep the large modules of the full chip apart, so that abc maps each of them
# alone. This bounds the run time and memory of a netlist of millions of cells.
synth:
	$(call krk_synth_recipe,$(SYNTH_TOP),SYNTH_HIERARCHICAL=1)
