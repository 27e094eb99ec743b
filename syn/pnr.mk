# Layout targets

# PNR_QUBITS=24 lays the units out at the 24-qubit size, read from
# rtl/krk_full_q24.f, in a work area of their own
PNR_QUBITS ?= 16
PNR_BUILD ?= $(abspath $(or $(BUILD),build)/pnr$(if $(filter 24,$(PNR_QUBITS)),-q24))
pnr_size = $(if $(filter 24,$(PNR_QUBITS)),KRK_BUILD=full_q24)
PNR_CORES ?= 2
PNR_MEMORY_KB ?= 20000000

# Every distinct unit of both chips, laid out alone at its chip parameters
PNR_UNITS ?= krk_timebase krk_time_copy krk_event_queue krk_sequencer krk_barrier \
  krk_wait_unit krk_parity_unit krk_router_regs krk_sincos krk_nco_channel krk_mixer \
  krk_discriminator krk_link_rx krk_link_regs krk_host krk_global_regs krk_dma_engine \
  krk_dma_regs krk_ingress krk_integrator krk_readout_regs krk_capture krk_link_tx \
  krk_error_collector krk_record_path krk_router krk_integrator_context

# The units whose parameters differ at 24 qubits. Two are left out. The
# record path is laid out at four channels at either size, which is the same
# RTL. The readout registers repeat one bank per channel and pass 40,000 cells
# at 24 channels, and their reduced size is the 16-channel block already laid
# out.
PNR_UNITS_Q24 := krk_wait_unit krk_parity_unit krk_barrier krk_router krk_error_collector \
  krk_router_regs krk_link_regs krk_global_regs krk_host krk_link_tx krk_link_rx \
  krk_nco_channel
ifeq ($(PNR_QUBITS),24)
PNR_UNITS := $(PNR_UNITS_Q24)
endif

# Flow settings of a unit that differ from config.mk, as VARIABLE=value words.
# Units with many ports for their area get a lower utilization so that the
# pins fit on the die edge.
pnr_settings.krk_time_copy := CORE_UTILIZATION=10
pnr_settings.krk_parity_unit := CORE_UTILIZATION=10
pnr_settings.krk_router_regs := CORE_UTILIZATION=15
pnr_settings.krk_link_regs := CORE_UTILIZATION=20
pnr_settings.krk_dma_regs := CORE_UTILIZATION=20
pnr_settings.krk_host := CORE_UTILIZATION=7
pnr_settings.krk_global_regs := CORE_UTILIZATION=20

# The capture buffer's two fakeram7_2048x39 macros are 166.6 um tall, more
# than the side of a core at 40 % utilization. Their clock pins end far from
# the data flops, and routing moved the macro data paths from 15 ps to -19.3 ps
# of hold at BC, so the hold repair gets a 50 ps margin there. Its input pins
# crowd the die edge of a core at 20 %, where global routing left 58 overflows,
# so its core is larger.
pnr_settings.krk_capture := CORE_UTILIZATION=14 HOLD_SLACK_MARGIN=50

# The sequencer's second run missed hold at BC by 17.1 ps on the paths from
# the host write data register into its instruction memory macros, as the
# capture buffer did into its macros, so it gets the same margin. With it,
# hold repair delayed the static index_i port by about 635 ps, which left
# setup 31.8 ps short into the timeline's cursor.
# Its index_i port is a constant of each instance and is not timed
# (syn/constraint_sequencer.sdc).
pnr_settings.krk_sequencer := HOLD_SLACK_MARGIN=50 SDC_FILE=$(SYNTH_DIR)/constraint_sequencer.sdc

# The wait unit's 36-source result select and the barrier's cursor compares
# left 15,969 and about 4,200 router violations after the first iteration at
# 40 % utilization
pnr_settings.krk_wait_unit := CORE_UTILIZATION=25
pnr_settings.krk_barrier := CORE_UTILIZATION=30

# The integrator left 5,612 router violations after the first iteration.
# Global routing finds no overflow there, but placement packs its cells at the
# 0.60 target density into two thirds of the core and leaves the rest empty.
# Spread them at a lower density on the same die rather than enlarge the die,
# because the router's memory grows with die area and its first run ran out.
pnr_settings.krk_integrator := PLACE_DENSITY=0.45
# The integrator passes 40,000 cells, so its two window contexts, which hold
# its multipliers and accumulators, are also laid out alone
pnr_settings.krk_integrator_context := PLACE_DENSITY=0.45

# The error collector of the full chip has 70 sources (104 at 24 qubits) and a two-deep queue,
# and its 4,483 pins need a core at 30 % utilization. About 4,860 of its flops
# load straight from input ports and need more hold delay than BUFx2 cells
# within the buffer limit can give, so its don't-use list keeps the platform's
# hold buffers (HB*xp67) and drops every other xp cell as the stock list does.
pnr_error_sources := $(if $(filter 24,$(PNR_QUBITS)),104,70)
# Its third run, at 30 %, left 14,281 router violations after the first
# iteration, once clock tree synthesis had put 7,805 hold buffers among the
# flops that placement had packed at the 0.60 target density. A core at 24 %
# and a density of 0.45 leave room for them, at the cost of router memory,
# which was 13 GB at 30 % and grows with the die.
pnr_settings.krk_error_collector := VERILOG_TOP_PARAMS="N_SOURCES $(pnr_error_sources) DEPTH 2" \
  CORE_UTILIZATION=24 PLACE_DENSITY=0.45 \
  DONT_USE_CELLS="*x1p*_ASAP7* A*xp*_ASAP7* HA*xp*_ASAP7* I*xp*_ASAP7* M*xp*_ASAP7* N*xp*_ASAP7* O*xp*_ASAP7* X*xp*_ASAP7* SDF* ICG*"

# The record path (92,903 cells) and the router (333,455 cells) are past the
# 40,000 cells of one layout run, so they are laid out at reduced sizes: the
# record path with four channels, and the router with two sequencers and one
# parity unit beside its own logic for sixteen local and sixteen remote
# channels. Their wait and parity units are also laid out alone at full size.
pnr_settings.krk_record_path := VERILOG_TOP_PARAMS="NumChannels 4"
# The NCO channel's six oscillators, each with two 1,024-entry table halves,
# pass 80,000 cells, so it is laid out with two lanes. Each oscillator is also
# laid out alone (krk_sincos).
pnr_settings.krk_nco_channel := VERILOG_TOP_PARAMS="NumLanes 2"
# The reduced router still has 8,084 pins and 6,035 um2 (40,864 cells) in
# synthesis, because its channel logic rather than its sequencer count sets
# its size, and at 20 % its core would offer about 7,260 pin places
pnr_settings.krk_router := VERILOG_TOP_PARAMS="NumSequencers 2 NumParity 1" CORE_UTILIZATION=13

# At 24 qubits the ports of a unit grow with the channels or sequencers
# faster than its cells, and the parity unit, router registers and link
# transmitter stopped in pin placement at their 16-qubit utilization. Pin
# placement finds about 10.4 places per um of core edge, so a unit of
# synthesized area A with P pins needs a utilization below A * (41.8 / P)^2,
# and each is set to leave a tenth or more of the places spare. The router
# registers (2,903 pins, 616 um2) and the parity unit (5,329 pins, about
# 1,280 um2) would keep only 3 % and 6 % spare at 12 % and 7 %, and the host
# (5,996 pins, 1,016 um2) would not fit at its 16-qubit 7 %.
ifeq ($(PNR_QUBITS),24)
pnr_settings.krk_parity_unit := CORE_UTILIZATION=6
pnr_settings.krk_router_regs := CORE_UTILIZATION=10
pnr_settings.krk_host := CORE_UTILIZATION=4
pnr_settings.krk_link_tx := CORE_UTILIZATION=30
pnr_settings.krk_link_rx := CORE_UTILIZATION=20
# The wait unit's first run at 15 % left 27,955 router violations after the
# first iteration of detailed routing. Placement fills the core only to the
# 0.60 target density, so the cells of a core at 15 % sit in a quarter of it.
# Spread at a density of 0.30 on the same die, they routed clean.
pnr_settings.krk_wait_unit := CORE_UTILIZATION=15 PLACE_DENSITY=0.30
pnr_settings.krk_barrier := CORE_UTILIZATION=20
# The reduced router has 11,804 pins and 8,691 um2 (59,515 cells), which fill
# the places of a core at 11 %
pnr_settings.krk_router := VERILOG_TOP_PARAMS="NumSequencers 2 NumParity 1" CORE_UTILIZATION=8
# The error collector of 104 sources has 6,557 pins and 5,612 um2
pnr_settings.krk_error_collector := $(subst CORE_UTILIZATION=24,CORE_UTILIZATION=18,$(pnr_settings.krk_error_collector))
endif

# Every unit is repaired for hold with the margin of config.mk. The hold
# repair may insert more buffers than the stock limit (syn/pnr_hold.tcl),
# because with the stock limit it stopped on the DMA engine, the global
# registers and the link receiver before hold was met.

define krk_pnr_recipe
	@[ -n "$(FLOW_HOME)" ] || { echo "FAIL pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_BUILD)/$(1)
	@echo "lay out $(1) (log in $(PNR_BUILD)/$(1)/flow.log)"
	@start=$$(date +%s); ulimit -v $(PNR_MEMORY_KB) && TMPDIR=/tmp $(MAKE) --no-print-directory \
	  -C $(FLOW_HOME) DESIGN_CONFIG=$(SYNTH_DIR)/config.mk WORK_HOME=$(PNR_BUILD)/$(1) \
	  DESIGN_NAME=$(1) DESIGN_NICKNAME=$(1) NUM_CORES=$(PNR_CORES) $(pnr_size) \
	  PRE_CTS_TCL=$(SYNTH_DIR)/pnr_hold.tcl PRE_GLOBAL_ROUTE_TCL=$(SYNTH_DIR)/pnr_hold.tcl \
	  POST_FINAL_REPORT_TCL=$(SYNTH_DIR)/pnr_corners.tcl $(pnr_settings.$(1)) finish \
	  > $(PNR_BUILD)/$(1)/flow.log 2>&1; status=$$?; \
	  echo "layout of $(1) took $$(( $$(date +%s) - start )) s"; \
	  [ $$status -eq 0 ] || { grep -E 'ERROR|Error|bad_alloc|Killed' $(PNR_BUILD)/$(1)/flow.log | head -n 20; \
	    echo "FAIL $(1): layout flow failed"; exit 1; }
	@$(PYTHON) $(SYNTH_DIR)/pnr_report.py --build $(PNR_BUILD) $(1)
endef

.PHONY: pnr pnr-unit pnr-report

# make pnr UNIT=NAME lays out one unit, make pnr all of them in turn
ifneq ($(UNIT),)
pnr: pnr-unit
else
pnr:
	@failed=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || failed=1; done; \
	  $(PYTHON) $(SYNTH_DIR)/pnr_report.py --build $(PNR_BUILD) $(PNR_UNITS) && [ $$failed -eq 0 ]
endif

pnr-unit:
	$(call krk_pnr_recipe,$(UNIT))

# Table of the units already laid out
pnr-report:
	@$(PYTHON) $(SYNTH_DIR)/pnr_report.py --build $(PNR_BUILD) $(or $(UNIT),$(PNR_UNITS))
