# Sample ingress test

INGRESS_TB := dv/unit/ingress
INGRESS_BIN := $(BUILD)/tests/ingress/obj/Vkrk_ingress

# The harness preloads the error counters, so their flops stay visible
$(INGRESS_BIN): $(KRK_SOURCES) $(VLT) dv/coverage.vlt $(MAKEFILE_LIST) $(INGRESS_TB)/tb_ingress.cpp \
    dv/unit/nco/tb_bits.h
	@mkdir -p $(BUILD)/tests/ingress
	@echo "build ingress"
	+@{ $(VERILATOR) --cc --exe --assert -Wall $(VLT) --x-assign unique \
	  --x-initial unique --public-flat-rw $(KRK_COVERAGE_FLAGS) --top-module krk_ingress \
	  -Mdir $(BUILD)/tests/ingress/obj +incdir+rtl/include rtl/pkg/krk_pkg.sv \
	  rtl/common/krk_rr_pick.sv rtl/readout/krk_ingress.sv $(INGRESS_TB)/tb_ingress.cpp && \
	  $(call krk_model_make,$(BUILD)/tests/ingress/obj,Vkrk_ingress); } \
	  > $(BUILD)/tests/ingress/build.log 2>&1 || \
	  { grep -E '^%(Error|Warning)|error:' $(BUILD)/tests/ingress/build.log | head -n 10; \
	    echo "FAIL ingress: build failed (log in $(BUILD)/tests/ingress/build.log)"; exit 1; }

$(eval $(call krk_cmd_test,ingress,$(INGRESS_BIN),\
  $(INGRESS_BIN) +verilator+seed+$(or $(SEED),9) +verilator+rand+reset+2 \
  $(call krk_coverage_plusarg,ingress)))
