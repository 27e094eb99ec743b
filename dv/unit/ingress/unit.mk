# Sample ingress tests

INGRESS_TB := dv/unit/ingress

# Build the harness: test name, size and feedline flags. The harness preloads
# the error counters, so their flops stay visible.
define ingress_harness
$(BUILD)/tests/$(1)/obj/Vkrk_ingress: $(KRK_SOURCES) $(VLT) dv/coverage.vlt $(MAKEFILE_LIST) \
    $(INGRESS_TB)/tb_ingress.cpp dv/unit/nco/tb_bits.h $(KRK_HARNESS_RUNTIME)/commands
	@mkdir -p $(BUILD)/tests/$(1)
	@echo "build $(1)"
	+@$(KRK_TIME_FORMAT); { time { $(VERILATOR) $(KRK_HARNESS_FLAGS) --public-flat-rw $(2) \
	  --top-module krk_ingress -Mdir $(BUILD)/tests/$(1)/obj +incdir+rtl/include rtl/pkg/krk_pkg.sv \
	  rtl/common/krk_rr_pick.sv rtl/readout/krk_ingress.sv $(INGRESS_TB)/tb_ingress.cpp && \
	  $(call krk_runtime_copy,$(BUILD)/tests/$(1)/obj,Vkrk_ingress,$(KRK_HARNESS_RUNTIME),$(KRK_HARNESS_RUNTIME_OBJECTS)) && \
	  $(call krk_unit_make,$(BUILD)/tests/$(1)/obj,Vkrk_ingress); } \
	  > $(BUILD)/tests/$(1)/build.log 2>&1; } 2> $(BUILD)/tests/$(1)/build.time || \
	  { grep -E '^%(Error|Warning)|error:' $(BUILD)/tests/$(1)/build.log | head -n 10; \
	    echo "FAIL $(1): build failed (log in $(BUILD)/tests/$(1)/build.log)"; exit 1; }

$(eval $(call krk_cmd_test,$(1),$(BUILD)/tests/$(1)/obj/Vkrk_ingress,\
  $(BUILD)/tests/$(1)/obj/Vkrk_ingress +verilator+seed+$(or $(SEED),9) +verilator+rand+reset+2 \
  $(call krk_coverage_plusarg,$(1))))
endef

$(eval $(call ingress_harness,ingress,))

# The third feedline of a 24-qubit chip
$(eval $(call ingress_harness,ingress_q24,+define+KRK_QUBITS=24 -CFLAGS -DKRK_FEEDLINE=2))
