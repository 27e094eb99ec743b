# Result router tests and proof

ROUTER_RTL := $(addprefix rtl/control/,krk_wait_unit.sv krk_parity_unit.sv krk_router_regs.sv \
  krk_router.sv)
ROUTER_TB := $(ROUTER_RTL) $(call krk_cover_points,parity_unit) dv/formal/router/krk_router_check.sv \
  dv/unit/router/krk_router_model_pkg.sv dv/unit/router/tb_krk_router.sv

# The testbench helpers take int arguments and the model keeps whole results,
# so parts of both are unused by design. The model class lives in its package.
ROUTER_TB_FLAGS := -Wno-UNUSEDSIGNAL -Wno-DECLFILENAME

$(eval $(call krk_sv_test,router_random,tb_krk_router,$(KRK_COMMON_FILES) $(ROUTER_TB),61,$(ROUTER_TB_FLAGS)))

# 24 local and 24 remote channels, 52 bus slots
$(eval $(call krk_sv_test,router_random_q24,tb_krk_router,$(KRK_COMMON_FILES) $(ROUTER_TB),62,$(ROUTER_TB_FLAGS) +define+KRK_QUBITS=24))

# Proof of tag delivery by k-induction at 2 channels, 2 sequencers, 1 parity unit, 2 slots
SBY ?= sby
FORMAL_TARGETS += formal-router

.PHONY: formal-router
formal-router:
	@mkdir -p $(BUILD)/formal
	cd dv/formal/router && $(SBY) -f -j 2 --prefix $(abspath $(BUILD))/formal/router router.sby
