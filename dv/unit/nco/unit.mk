# NCO and mixer bank tests

NCO_TB := dv/unit/nco
NCO_RTL := +incdir+rtl/include rtl/pkg/krk_pkg.sv \
  $(addprefix rtl/readout/,krk_sincos_table.sv krk_sincos.sv krk_nco_channel.sv \
  krk_mixer.sv krk_nco_mixer.sv)
NCO_SEED := $(or $(SEED),5)

# Build a C++ harness: top module, harness source, test name, optimization
# and size flags
define nco_harness
$(BUILD)/tests/$(3)/obj/V$(1): $(KRK_SOURCES) $(VLT) dv/coverage.vlt $(MAKEFILE_LIST) \
    $(NCO_TB)/$(2) $(NCO_TB)/tb_bits.h $(NCO_TB)/nco_model.h $(KRK_HARNESS_RUNTIME)/commands
	@mkdir -p $(BUILD)/tests/$(3)
	@echo "build $(3)"
	+@$(KRK_TIME_FORMAT); { time { $(VERILATOR) $(KRK_HARNESS_FLAGS) $(5) --top-module $(1) \
	  -Mdir $(BUILD)/tests/$(3)/obj $(NCO_RTL) $(NCO_TB)/$(2) && \
	  $(call krk_runtime_copy,$(BUILD)/tests/$(3)/obj,V$(1),$(KRK_HARNESS_RUNTIME),$(KRK_HARNESS_RUNTIME_OBJECTS)) && \
	  $(call krk_unit_make,$(BUILD)/tests/$(3)/obj,V$(1)) OPT_FAST=$(4); } \
	  > $(BUILD)/tests/$(3)/build.log 2>&1; } 2> $(BUILD)/tests/$(3)/build.time || \
	  { grep -E '^%(Error|Warning)|error:' $(BUILD)/tests/$(3)/build.log | head -n 10; \
	    echo "FAIL $(3): build failed (log in $(BUILD)/tests/$(3)/build.log)"; exit 1; }
endef

# With coverage, the mixer bank compiles in about 90 CPU seconds at -O0 and
# its test runs for about six. A build of the bank at -Os was stopped after
# 2,600 CPU seconds. The single channel of the SFDR test stays at -Os, which
# takes about 180 CPU seconds to compile, for its four-million-sample sweep.
$(eval $(call nco_harness,krk_nco_mixer,tb_nco_mixer.cpp,nco_mixer,$(KRK_SIM_OPT)))
$(eval $(call nco_harness,krk_nco_channel,tb_nco_channel.cpp,nco_sfdr,$(KRK_SIM_OPT_LONG)))

# 24 qubits, whose channels select among three feedlines
$(eval $(call nco_harness,krk_nco_mixer,tb_nco_mixer.cpp,nco_mixer_q24,$(KRK_SIM_OPT),\
  +define+KRK_QUBITS=24 -CFLAGS -DKRK_QUBITS=24))

NCO_MIXER_BIN := $(BUILD)/tests/nco_mixer/obj/Vkrk_nco_mixer
NCO_MIXER_Q24_BIN := $(BUILD)/tests/nco_mixer_q24/obj/Vkrk_nco_mixer
NCO_CHANNEL_BIN := $(BUILD)/tests/nco_sfdr/obj/Vkrk_nco_channel

$(eval $(call krk_cmd_test,nco_mixer,$(NCO_MIXER_BIN),\
  $(NCO_MIXER_BIN) +verilator+seed+$(NCO_SEED) +verilator+rand+reset+2 \
  $(call krk_coverage_plusarg,nco_mixer)))

# A reset of two cycles, the shortest that the reset synchronizer gives
$(eval $(call krk_cmd_test,nco_mixer_short_reset,$(NCO_MIXER_BIN),\
  $(NCO_MIXER_BIN) +verilator+seed+$(NCO_SEED) +verilator+rand+reset+2 \
  $(call krk_coverage_plusarg,nco_mixer_short_reset) --short-reset))

$(eval $(call krk_cmd_test,nco_mixer_q24,$(NCO_MIXER_Q24_BIN),\
  $(NCO_MIXER_Q24_BIN) +verilator+seed+$(NCO_SEED) +verilator+rand+reset+2 \
  $(call krk_coverage_plusarg,nco_mixer_q24)))

$(eval $(call krk_cmd_test,nco_sfdr,$(NCO_CHANNEL_BIN),\
  $(PYTHON) $(NCO_TB)/sfdr.py --sim $(NCO_CHANNEL_BIN) --out $(BUILD)/tests/nco_sfdr/capture \
  --set quick +verilator+seed+$(NCO_SEED) +verilator+rand+reset+2 \
  $(call krk_coverage_plusarg,nco_sfdr)))

# Measure every frequency of the full set and print each figure
.PHONY: sfdr
sfdr: $(NCO_CHANNEL_BIN)
	$(PYTHON) $(NCO_TB)/sfdr.py --sim $(NCO_CHANNEL_BIN) --out $(BUILD)/sfdr --set full \
	  +verilator+seed+$(NCO_SEED) +verilator+rand+reset+2
