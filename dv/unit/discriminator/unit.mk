# Discriminator and readout register test

DISCRIMINATOR_TB := $(KRK_COMMON_FILES) $(addprefix rtl/readout/,krk_discriminator_pkg.sv \
  krk_discriminator.sv krk_readout_regs.sv) dv/unit/integrator/krk_integrator_model_pkg.sv \
  dv/unit/discriminator/tb_krk_discriminator.sv

# The testbench reads parts of whole records, and the model package holds
# several classes, none named after the file.
DISCRIMINATOR_TB_FLAGS := -Wno-UNUSEDSIGNAL -Wno-DECLFILENAME

$(eval $(call krk_sv_test,discriminator,tb_krk_discriminator,$(DISCRIMINATOR_TB),33,\
  $(DISCRIMINATOR_TB_FLAGS)))
