# Integrator tests, with the discriminator behind the integrator

INTEGRATOR_RTL := $(addprefix rtl/readout/,krk_integrator_pkg.sv krk_integrator_weights.sv \
  krk_integrator_context.sv krk_integrator.sv krk_discriminator_pkg.sv krk_discriminator.sv)
INTEGRATOR_MODEL := dv/unit/integrator/krk_integrator_model_pkg.sv
INTEGRATOR_TB := $(KRK_COMMON_FILES) $(INTEGRATOR_RTL) $(INTEGRATOR_MODEL) \
  dv/unit/integrator/tb_krk_integrator.sv

# The model keeps whole records of which each check reads a part, and its
# package holds several classes, none named after the file.
INTEGRATOR_TB_FLAGS := -Wno-UNUSEDSIGNAL -Wno-DECLFILENAME

$(eval $(call krk_sv_test,integrator,tb_krk_integrator,$(INTEGRATOR_TB),31,$(INTEGRATOR_TB_FLAGS)))
$(eval $(call krk_sv_test,integrator_booking,tb_krk_integrator,$(INTEGRATOR_TB),33,\
  $(INTEGRATOR_TB_FLAGS),+mode=booking))
$(eval $(call krk_sv_test,integrator_random,tb_krk_integrator,$(INTEGRATOR_TB),32,\
  $(INTEGRATOR_TB_FLAGS),+mode=random +windows=6000))

# Back-to-back windows of the minimum length at each size built. The reduced
# size has a bench of its own, because KRK_QUBITS sets the package.
$(eval $(call krk_sv_test,integrator_min_windows,tb_krk_integrator,$(INTEGRATOR_TB),34,\
  $(INTEGRATOR_TB_FLAGS),+mode=minimum))
$(eval $(call krk_sv_test,integrator_min_windows_reduced,tb_krk_integrator,$(INTEGRATOR_TB),34,\
  $(INTEGRATOR_TB_FLAGS) +define+KRK_QUBITS=4,+mode=minimum))

# Proof of the order store: one result per acquire taken, in acquire order
SBY ?= sby
FORMAL_TARGETS += formal-integrator

.PHONY: formal-integrator
formal-integrator:
	@mkdir -p $(BUILD)/formal
	cd dv/formal/integrator && $(SBY) -f -j 2 --prefix $(abspath $(BUILD))/formal/integrator \
	  integrator.sby
