# Feedback link test

LINK_RTL := $(addprefix rtl/link/,krk_crc16.sv krk_link_tx.sv krk_link_rx.sv krk_link_regs.sv)

# The models keep whole results and entries, so parts of them are unused
LINK_TB_FLAGS := -Wno-UNUSEDSIGNAL

$(eval $(call krk_sv_test,link,tb_krk_link,$(KRK_COMMON_FILES) $(LINK_RTL) dv/unit/link/tb_krk_link.sv,71,$(LINK_TB_FLAGS)))

# Four qubits, where entries of channels 4 to 31 are dropped
$(eval $(call krk_sv_test,link_reduced,tb_krk_link,$(KRK_COMMON_FILES) $(LINK_RTL) dv/unit/link/tb_krk_link.sv,72,\
  $(LINK_TB_FLAGS) +define+KRK_QUBITS=4))

# 24 qubits, where more channels can have a result than a packet holds
$(eval $(call krk_sv_test,link_q24,tb_krk_link,$(KRK_COMMON_FILES) $(LINK_RTL) dv/unit/link/tb_krk_link.sv,73,\
  $(LINK_TB_FLAGS) +define+KRK_QUBITS=24))
