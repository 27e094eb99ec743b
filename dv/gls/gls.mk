# Gate-level simulation

GLS_CHIP ?= full
GLS_SCOPE ?= units
GLS_QUBITS ?= 16
GLS_CYCLES ?= 200
GLS_MEMORY_KB ?= 16000000
GLS_TIMEOUT ?= 7200
IVERILOG ?= iverilog
VVP ?= vvp

# Size of the run. GLS_QUBITS=4 takes the reduced file lists (rtl/krk_full_q4.f
# and rtl/krk_drive_q4.f), and its netlists, models and logs go to folders
# of their own with -q4 in the name.
gls_size := $(if $(filter 4,$(GLS_QUBITS)),_q4)
gls_tag := $(subst _,-,$(gls_size))
gls_build := $(GLS_CHIP)$(gls_size)
gls_list := $(call krk_list_expand,rtl/krk_$(gls_build).f,.)

# Units that run as netlists inside the RTL chip. Each is used at its default
# parameters, so one netlist serves every instance.
GLS_UNITS_full := krk_router krk_discriminator krk_timebase
GLS_UNITS_drive := krk_router krk_link_rx krk_timebase
GLS_UNITS ?= $(GLS_UNITS_$(GLS_CHIP))

# Test and seed per chip. The drive-only chip runs with an RTL full chip
# across the link, which measures for it.
gls_test_full := active_reset
gls_test_drive := link_loss
gls_seed_full := 12
gls_seed_drive := 44

gls_top := $(top_$(GLS_CHIP))

# Synthesize a chip in the work area of make synth (SYNTH_BUILD_Q4 at the
# reduced size), or a unit with its modules kept in a work area of its own,
# without the timing step. A unit is read from the full chip's list, which
# holds every unit. A unit without a timestamp copy must not name
# krk_time_copy as a kept module, because Yosys stops on a kept module that
# does not exist.
GLS_SYNTH_BUILD := $(abspath $(BUILD))/gls/synth$(gls_tag)
gls_chip_work := $(if $(gls_size),$(SYNTH_BUILD_Q4),$(SYNTH_BUILD))
gls_is_chip = $(filter krk_qrs_top krk_qrs_drive_top,$(1))
gls_work = $(if $(call gls_is_chip,$(1)),$(gls_chip_work),$(GLS_SYNTH_BUILD))
gls_netlist = $(call gls_work,$(1))/$(1)/results/asap7/$(1)/base/1_2_yosys.v
gls_flow_args = SYNTH_HIERARCHICAL=1 $(if $(filter krk_qrs_top,$(1)),KRK_BUILD=full$(gls_size),$(if \
  $(filter krk_qrs_drive_top,$(1)),KRK_BUILD=drive$(gls_size),KRK_BUILD=full$(gls_size) SYNTH_KEEP_MODULES=))

GLS_DIR := $(abspath $(BUILD))/gls/$(GLS_CHIP)$(gls_tag)-$(GLS_SCOPE)
GLS_CELL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS := $(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(GLS_CELL_DIR)/empty.v

# Verilator takes the flops and latches from dv/gls, because it simulates the
# sequential UDPs of the platform models out of order
GLS_SEQ_CELLS := $(wildcard $(GLS_CELL_DIR)/*_SEQ_RVT_*.v)
GLS_VERILATOR_CELLS := $(filter-out $(GLS_SEQ_CELLS),$(GLS_CELLS)) dv/gls/krk_asap7_seq_cells.v
gls_chip_netlist = $(call gls_netlist,$(gls_top))
gls_unit_netlists = $(foreach unit,$(GLS_UNITS),$(GLS_DIR)/units/$(unit).v)

# A unit with unpacked array ports runs behind a wrapper of the same name,
# because the netlist flattens each such port into one vector
gls_wrappers = $(wildcard $(GLS_UNITS:%=dv/gls/%_gls.sv))
gls_unit_sources = $(foreach unit,$(GLS_UNITS),$(shell grep -lx 'module $(unit)' $(RTL_FILES)))

# Verilate each unit netlist, and the kept modules of a chip netlist that come
# once per sequencer or are large, as hierarchical blocks. A module used many
# times is then verilated once, and the peak memory is that of the largest
# block rather than of the whole model.
gls_unit_tops = $(foreach unit,$(GLS_UNITS),$(if $(wildcard dv/gls/$(unit)_gls.sv),$(unit)_netlist,$(unit)))
gls_hier_chip_drive := krk_event_queue krk_seq_alu krk_seq_control krk_seq_fetch krk_seq_regs krk_seq_timeline \
  krk_wait_unit krk_parity_unit krk_record_path
gls_hier_chip_full := krk_seq_alu krk_seq_control krk_seq_fetch krk_seq_regs krk_seq_timeline krk_wait_unit \
  krk_parity_unit krk_record_path krk_discriminator krk_integrator krk_mixer krk_nco_channel \
  krk_event_queue$$krk_qrs_top.u_control.g_seq[0].u_trigger_queue \
  krk_event_queue$$krk_qrs_top.u_control.g_seq[0].g_acquire.u_acquire_queue
GLS_HIER_BLOCKS ?= $(if $(filter chip,$(GLS_SCOPE)),$(gls_hier_chip_$(GLS_CHIP)),$(gls_unit_tops))
gls_hier_config = $(if $(strip $(GLS_HIER_BLOCKS)),$(GLS_DIR)/hier.vlt)

ifeq ($(GLS_SCOPE),chip)
gls_sources = $(gls_hier_config) $(gls_chip_netlist) $(KRK_MACRO_MODELS) $(GLS_VERILATOR_CELLS)
else
gls_sources = $(gls_hier_config) $(filter +incdir+% +define+%,$(gls_list)) \
  $(filter-out $(gls_unit_sources),$(call krk_list_sources,$(gls_list))) \
  $(gls_wrappers) $(gls_unit_netlists) $(KRK_MACRO_MODELS) $(GLS_VERILATOR_CELLS)
endif

.PHONY: gls gls-x gls-x-units gls-compare gls-setup gls-netlists

gls-setup:
	@[ -n "$(FLOW_HOME)" ] || { echo "FAIL gls: FLOW_HOME is not set"; exit 1; }
	@[ -n "$(gls_top)" ] || { echo "FAIL gls: GLS_CHIP must be full or drive"; exit 1; }
	@case "$(GLS_QUBITS)" in 16|4) ;; *) echo "FAIL gls: GLS_QUBITS must be 16 or 4"; exit 1;; esac
	@case "$(GLS_SCOPE)" in chip|units) ;; *) echo "FAIL gls: GLS_SCOPE must be chip or units"; exit 1;; esac
	@[ "$(GLS_SCOPE)" = chip ] || [ $(words $(gls_unit_sources)) -eq $(words $(GLS_UNITS)) ] || \
	  { echo "FAIL gls: a unit of '$(GLS_UNITS)' has no source file of its own"; exit 1; }

gls-synth-%:
	@[ -n "$(FLOW_HOME)" ] || { echo "FAIL gls: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(call gls_work,$*)/$*
	@echo "synthesize $* (log in $(call gls_work,$*)/$*/synth.log)"
	@start=$$(date +%s); ulimit -v $(SYNTH_MEMORY_KB) && TMPDIR=/tmp $(MAKE) --no-print-directory -C $(FLOW_HOME) \
	  DESIGN_CONFIG=$(SYNTH_DIR)/config.mk WORK_HOME=$(call gls_work,$*)/$* DESIGN_NAME=$* DESIGN_NICKNAME=$* \
	  NUM_CORES=$(SYNTH_CORES) $(call gls_flow_args,$*) $(call gls_netlist,$*) \
	  > $(call gls_work,$*)/$*/synth.log 2>&1 || \
	  { grep -E 'ERROR|Error|bad_alloc|Killed' $(call gls_work,$*)/$*/synth.log | head -n 20; \
	    echo "FAIL $*: synthesis failed"; exit 1; }; \
	  echo "synthesis of $* took $$(( $$(date +%s) - start )) s"

# The chip netlists are synthesized once and only when missing, because each
# takes 8 to 20 minutes. The unit netlists follow their sources.
gls-netlists: gls-setup
ifeq ($(GLS_SCOPE),chip)
	@[ -f $(gls_chip_netlist) ] || $(MAKE) --no-print-directory gls-synth-$(gls_top)
else
	@for unit in $(GLS_UNITS); do $(MAKE) --no-print-directory gls-synth-$$unit || exit 1; done
endif

# Give the kept modules of each unit netlist names of their own
define gls_unit_rule
$(GLS_DIR)/units/$(1).v: $(call gls_netlist,$(1)) dv/gls/prefix_modules.py
	@mkdir -p $$(@D)
	@$(PYTHON) dv/gls/prefix_modules.py $$< $$@ --top $(1) \
	  $(if $(wildcard dv/gls/$(1)_gls.sv),--rename-top $(1)_netlist)
endef

$(foreach unit,$(GLS_UNITS),$(eval $(call gls_unit_rule,$(unit))))

# Keep the source list in a file that changes only with the list
$(GLS_DIR)/sources.f: FORCE
	@mkdir -p $(@D)
	@printf '%s\n' $(gls_sources) > $@.new
	@cmp -s $@.new $@ && rm $@.new || mv $@.new $@

# Name the hierarchical blocks in a configuration file that changes only with
# the list
$(GLS_DIR)/hier.vlt: FORCE
	@mkdir -p $(@D)
	@{ echo '`verilator_config'; $(foreach block,$(GLS_HIER_BLOCKS),echo 'hier_block -module "$(block)"';) } > $@.new
	@cmp -s $@.new $@ && rm $@.new || mv $@.new $@

# Top-level test on the netlist in Verilator
GLS_VFLAGS := --cc --assert $(VLT) -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-TIMESCALEMOD \
  --no-timing --x-assign unique --x-initial unique -O2 --output-split 20000 --output-split-cfuncs 2000 \
  -DKRK_ASAP7_MACROS $(if $(gls_hier_config),--hierarchical)
gls_model := $(GLS_DIR)/model/Vkrk_$(GLS_CHIP)
gls_hier_libs := $(GLS_DIR)/model/hier_libs

# Empty the model folder first. Verilator skips a run whose file list matches
# the one it left, and a verilation that was stopped leaves that list behind.
# With hierarchical blocks the first Verilator process is given a make that
# does nothing, so that it ends before the blocks are verilated instead of
# holding its memory while it waits for them.
$(gls_model).mk: $(GLS_DIR)/sources.f $(filter-out +%,$(gls_sources)) $(KRK_SOURCES) dv/gls/gls.mk
	@rm -rf $(@D) && mkdir -p $(@D)
	@echo "verilate $(gls_top) with $(if $(filter chip,$(GLS_SCOPE)),its chip netlist,netlists of $(GLS_UNITS))"
	@ulimit -v $(GLS_MEMORY_KB) && MAKE=true /usr/bin/time -f 'verilation took %e s and %M KiB' \
	  $(VERILATOR) $(GLS_VFLAGS) --prefix Vkrk_$(GLS_CHIP) --top-module $(gls_top) -Mdir $(@D) \
	  -f $(GLS_DIR)/sources.f > $(@D)/verilate.log 2>&1 || \
	  { grep -E '^%Error|Killed|bad_alloc' $(@D)/verilate.log | head -n 10; \
	    echo "FAIL gls: verilation failed (log in $(@D)/verilate.log)"; exit 1; }
	@tail -n 1 $(@D)/verilate.log
ifneq ($(gls_hier_config),)
	@echo 'verilate $(GLS_HIER_BLOCKS) and then the top one at a time (log in $(@D)/blocks.log)'
	@ulimit -v $(GLS_MEMORY_KB) && MAKEFLAGS= /usr/bin/time -f 'block verilation took %e s and %M KiB' \
	  make -C $(@D) -f Vkrk_$(GLS_CHIP)_hier.mk -j 1 hier_verilation > $(@D)/blocks.log 2>&1 || \
	  { grep -E '^%Error|Killed|bad_alloc' $(@D)/blocks.log | head -n 10; \
	    echo "FAIL gls: block verilation failed (log in $(@D)/blocks.log)"; exit 1; }
	@tail -n 1 $(@D)/blocks.log
endif

# Compile the libraries of the hierarchical blocks with the model and list
# them for the link
$(gls_model)__ALL.a: $(gls_model).mk
	@echo "compile the gate-level model"
	@sed -n 's|^  \(.*\.a\) \\$$|\1|p' $(gls_model)_hier.mk 2>/dev/null > $(gls_hier_libs) || true
	+@/usr/bin/time -f 'model compile took %e s' $(call krk_model_make,$(@D),Vkrk_$(GLS_CHIP)) \
	  OPT_FAST="$(TOP_TB_OPT_FAST)" OPT_SLOW="$(TOP_TB_OPT_SLOW)" Vkrk_$(GLS_CHIP)__ALL.a \
	  $$(cat $(gls_hier_libs)) \
	  verilated.o verilated_threads.o verilated_cov.o > $(@D)/build.log 2>&1 || \
	  { grep -E 'error|Killed' $(@D)/build.log | head -n 10; \
	    echo "FAIL gls: model compile failed (log in $(@D)/build.log)"; exit 1; }
	@tail -n 1 $(@D)/build.log

# The harness is compiled with coverage on, so the model brings the coverage
# runtime too
gls_runtime := $(addprefix $(GLS_DIR)/model/,verilated.o verilated_threads.o verilated_cov.o)

$(gls_runtime): $(gls_model)__ALL.a

# Harness objects of the size. The reduced testbench has no two-chip runner,
# so the drive-only chip at four qubits compiles its own.
gls_tb_obj := $(if $(gls_size),$(TOP_REDUCED_OBJ),$(TOP_TB_OBJ))
gls_tb_objects := $(if $(gls_size),$(TOP_REDUCED_OBJECTS),$(TOP_TB_OBJECTS))
gls_tb_runtime := $(if $(gls_size),$(TOP_REDUCED_RUNTIME),$(TOP_TB_RUNTIME))
gls_full_inputs := $(gls_tb_obj)/dut_full.o $(if $(gls_size),$(TOP_REDUCED_DIR),$(TOP_TB_DIR))/full/Vkrk_full__ALL.a
gls_main_two := $(if $(gls_size),$(GLS_DIR)/main_two.o,$(TOP_TB_OBJ)/main_two.o)

$(GLS_DIR)/main_two.o: dv/top/main.cpp
	@mkdir -p $(@D)
	@$(CXX) $(TOP_TB_CXXFLAGS) $(call krk_top_size_flags,$(GLS_QUBITS)) -DKRK_BENCH=2 -c -o $@ $<

$(GLS_DIR)/dut_$(GLS_CHIP).o: dv/top/dut_$(GLS_CHIP).cpp $(gls_model).mk
	@$(CXX) $(TOP_TB_CXXFLAGS) $(call krk_top_size_flags,$(GLS_QUBITS)) -I$(GLS_DIR)/model -c -o $@ $<

gls_inputs_full := $(gls_tb_obj)/main_full.o $(gls_tb_objects) $(GLS_DIR)/dut_full.o $(gls_model)__ALL.a \
  $(gls_runtime)
gls_inputs_drive := $(gls_main_two) $(gls_tb_objects) $(gls_full_inputs) $(GLS_DIR)/dut_drive.o \
  $(gls_model)__ALL.a $(gls_tb_runtime)

$(GLS_DIR)/krk_gls: $(gls_inputs_$(GLS_CHIP))
	@echo "link $(@F) for the $(GLS_CHIP) chip"
	@$(CXX) -o $@ $(filter %.o %.a,$^) $$(sed 's|^|$(GLS_DIR)/model/|' $(gls_hier_libs)) \
	  $(TOP_TB_LDLIBS)

gls: gls-netlists
	@$(MAKE) --no-print-directory $(GLS_DIR)/krk_gls
	@echo "run $(gls_test_$(GLS_CHIP)) on the gate-level $(GLS_CHIP) chip at $(GLS_QUBITS) qubits (log in $(GLS_DIR)/test/run.log)"
	@scripts/run-test.sh gls_$(GLS_CHIP) $(GLS_DIR)/test $(GLS_TIMEOUT) /usr/bin/time -f 'test took %e s and %M KiB' \
	  $(GLS_DIR)/krk_gls +test=$(gls_test_$(GLS_CHIP)) +seed=$(or $(SEED),$(gls_seed_$(GLS_CHIP))) \
	  +verilator+seed+$(or $(SEED),$(gls_seed_$(GLS_CHIP))) +verilator+rand+reset+2
	@grep -h 'test took' $(GLS_DIR)/test/run.log || true
	@grep -qx PASS $(GLS_DIR)/test/result

# Reset from X on the chip netlist in Icarus
# The testbench takes its port widths from the package, with the defines of
# the chip's file list
GLS_X_DIR := $(abspath $(BUILD))/gls/$(GLS_CHIP)$(gls_tag)-x
GLS_X_ARGS ?=
gls_x_define_full := -DKRK_GLS_FULL
gls_x_defines := $(gls_x_define_$(GLS_CHIP)) $(addprefix -D,$(call krk_list_defines,$(gls_list)))

$(GLS_X_DIR)/sim.vvp: dv/gls/krk_gls_x_tb.sv rtl/pkg/krk_pkg.sv $(KRK_MACRO_MODELS) dv/gls/gls.mk
	@mkdir -p $(@D)
	@echo "compile the $(gls_top) netlist at $(GLS_QUBITS) qubits for Icarus (log in $(@D)/compile.log)"
	@ulimit -v $(GLS_MEMORY_KB) && /usr/bin/time -f 'Icarus compile took %e s and %M KiB' \
	  $(IVERILOG) -g2012 $(gls_x_defines) -s krk_gls_x_tb -o $@ -I rtl/include rtl/pkg/krk_pkg.sv \
	  dv/gls/krk_gls_x_tb.sv $(gls_chip_netlist) $(KRK_MACRO_MODELS) $(GLS_CELLS) > $(@D)/compile.log 2>&1 || \
	  { grep -v 'sorry: ifnone' $(@D)/compile.log | head -n 10; echo "FAIL gls-x: Icarus compile failed"; exit 1; }
	@tail -n 1 $(@D)/compile.log

gls-x:
	@$(MAKE) --no-print-directory gls-netlists GLS_SCOPE=chip
	@[ ! $(GLS_X_DIR)/sim.vvp -ot $(gls_chip_netlist) ] || rm -f $(GLS_X_DIR)/sim.vvp
	@$(MAKE) --no-print-directory $(GLS_X_DIR)/sim.vvp
	@echo "run reset from X for $(GLS_CYCLES) cycles (log in $(GLS_X_DIR)/run.log)"
	@ulimit -v $(GLS_MEMORY_KB) && /usr/bin/time -f 'Icarus run took %e s and %M KiB' \
	  timeout $(GLS_TIMEOUT) $(VVP) -n $(GLS_X_DIR)/sim.vvp +cycles=$(GLS_CYCLES) $(GLS_X_ARGS) \
	  2>&1 | tee $(GLS_X_DIR)/run.log
	@grep -q '^PASS' $(GLS_X_DIR)/run.log && ! grep -q '^FAIL' $(GLS_X_DIR)/run.log

# Reset from X on unit netlists in Icarus
GLS_X_UNITS ?= krk_link_tx krk_integrator krk_discriminator krk_ingress krk_capture krk_nco_mixer \
  krk_readout_regs krk_timebase
GLS_X_UNIT_DIR := $(abspath $(BUILD))/gls/x-units$(gls_tag)

gls-x-unit-%:
	@mkdir -p $(GLS_X_UNIT_DIR)/$*
	@rm -f $(GLS_X_UNIT_DIR)/$*/result
	@$(MAKE) --no-print-directory gls-synth-$*
	@echo "compile the $* netlist for Icarus (log in $(GLS_X_UNIT_DIR)/$*/compile.log)"
	@define=KRK_GLS_X_$$(echo $* | sed 's/^krk_//' | tr a-z A-Z); \
	  ulimit -v $(GLS_MEMORY_KB) && /usr/bin/time -f 'Icarus compile took %e s and %M KiB' \
	  $(IVERILOG) -g2012 -D$$define $(addprefix -D,$(call krk_list_defines,$(gls_list))) -s krk_gls_x_unit_tb -o $(GLS_X_UNIT_DIR)/$*/sim.vvp -I rtl/include \
	  rtl/pkg/krk_pkg.sv rtl/readout/krk_integrator_pkg.sv dv/gls/krk_gls_x_unit_tb.sv $(call gls_netlist,$*) \
	  $(KRK_MACRO_MODELS) $(GLS_CELLS) \
	  > $(GLS_X_UNIT_DIR)/$*/compile.log 2>&1 || \
	  { grep -v 'sorry: ifnone' $(GLS_X_UNIT_DIR)/$*/compile.log | head -n 10; \
	    echo "FAIL Icarus compile" > $(GLS_X_UNIT_DIR)/$*/result; echo "FAIL $*: Icarus compile failed"; exit 1; }
	@tail -n 1 $(GLS_X_UNIT_DIR)/$*/compile.log
	@echo "run $* from X for $(GLS_CYCLES) cycles (log in $(GLS_X_UNIT_DIR)/$*/run.log)"
	@ulimit -v $(GLS_MEMORY_KB) && /usr/bin/time -f 'Icarus run took %e s and %M KiB' \
	  timeout $(GLS_TIMEOUT) $(VVP) -n $(GLS_X_UNIT_DIR)/$*/sim.vvp +cycles=$(GLS_CYCLES) $(GLS_X_ARGS) \
	  > $(GLS_X_UNIT_DIR)/$*/run.log 2>&1; \
	  grep -E '^(PASS|FAIL)|known in|still unknown|took' $(GLS_X_UNIT_DIR)/$*/run.log | head -n 8
	@if grep -q '^PASS' $(GLS_X_UNIT_DIR)/$*/run.log && ! grep -q '^FAIL' $(GLS_X_UNIT_DIR)/$*/run.log; then \
	  echo PASS > $(GLS_X_UNIT_DIR)/$*/result; \
	else echo "FAIL see run.log" > $(GLS_X_UNIT_DIR)/$*/result; exit 1; fi

# Run every unit even when one fails, then give the count
gls-x-units:
	@for unit in $(GLS_X_UNITS); do $(MAKE) --no-print-directory gls-x-unit-$$unit; done; \
	  passed=0; failed=0; \
	  for unit in $(GLS_X_UNITS); do \
	    if grep -qx PASS $(GLS_X_UNIT_DIR)/$$unit/result 2>/dev/null; then passed=$$((passed + 1)); \
	    else failed=$$((failed + 1)); echo "FAIL $$unit"; fi; \
	  done; \
	  echo "gls-x-units: $$passed passed, $$failed failed"; [ $$failed -eq 0 ]

# Discriminator netlist and RTL side by side in Verilator
# GLS_COMPARE_MODELS=platform takes the flops of the platform instead of those
# of dv/gls, which shows the fault that the latter avoid.
GLS_COMPARE_MODELS ?= project
GLS_COMPARE_DIR := $(abspath $(BUILD))/gls/compare-$(GLS_COMPARE_MODELS)
gls_compare_cells_project := $(GLS_VERILATOR_CELLS)
gls_compare_cells_platform := $(GLS_CELLS)
GLS_COMPARE_CELLS := $(gls_compare_cells_$(GLS_COMPARE_MODELS))
GLS_COMPARE_CYCLES ?= 20000
gls_compare_sources := +incdir+rtl/include rtl/pkg/krk_pkg.sv rtl/readout/krk_discriminator_pkg.sv \
  rtl/readout/krk_discriminator.sv $(GLS_COMPARE_DIR)/krk_discriminator_netlist.v $(GLS_COMPARE_CELLS) \
  dv/gls/krk_gls_compare_tb.sv

$(GLS_COMPARE_DIR)/krk_discriminator_netlist.v: $(call gls_netlist,krk_discriminator) dv/gls/prefix_modules.py
	@mkdir -p $(@D)
	@$(PYTHON) dv/gls/prefix_modules.py $< $@ --top krk_discriminator --rename-top krk_discriminator_netlist

$(GLS_COMPARE_DIR)/obj/Vkrk_gls_compare_tb: $(filter-out +%,$(gls_compare_sources)) dv/gls/gls.mk
	@echo "build the discriminator comparison (log in $(GLS_COMPARE_DIR)/build.log)"
	+@{ ulimit -v $(GLS_MEMORY_KB) && $(VERILATOR) --cc --exe --main --timing --assert $(VLT) -Wno-fatal -Wno-lint \
	  -Wno-style -Wno-SPECIFYIGN -Wno-TIMESCALEMOD --x-assign unique --x-initial unique \
	  --top-module krk_gls_compare_tb -Mdir $(GLS_COMPARE_DIR)/obj $(gls_compare_sources) && \
	  $(call krk_model_make,$(GLS_COMPARE_DIR)/obj,Vkrk_gls_compare_tb); } > $(GLS_COMPARE_DIR)/build.log 2>&1 || \
	  { grep -E '^%Error|error:|Killed' $(GLS_COMPARE_DIR)/build.log | head -n 10; \
	    echo "FAIL gls-compare: build failed"; exit 1; }

gls-compare:
	@case "$(GLS_COMPARE_MODELS)" in project|platform) ;; \
	  *) echo "FAIL gls-compare: GLS_COMPARE_MODELS must be project or platform"; exit 1;; esac
	@$(MAKE) --no-print-directory gls-synth-krk_discriminator
	@$(MAKE) --no-print-directory $(GLS_COMPARE_DIR)/obj/Vkrk_gls_compare_tb
	@scripts/run-test.sh gls_compare $(GLS_COMPARE_DIR) $(GLS_TIMEOUT) $(GLS_COMPARE_DIR)/obj/Vkrk_gls_compare_tb \
	  +cycles=$(GLS_COMPARE_CYCLES) +seed=$(or $(SEED),1) +verilator+seed+$(or $(SEED),1) +verilator+rand+reset+2
	@grep -h '^PASS\|^FAIL [0-9]' $(GLS_COMPARE_DIR)/run.log || true
	@grep -qx PASS $(GLS_COMPARE_DIR)/result
